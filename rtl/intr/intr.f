hn_intr_owner.sv
hn_intr_window.sv
hn_intr_table.sv
hn_intr_vinit.sv
hn_intr_timer.sv
hn_intr.sv
