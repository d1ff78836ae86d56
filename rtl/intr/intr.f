hn_intr.sv
