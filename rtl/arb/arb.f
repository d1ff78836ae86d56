hn_arb_pkg.sv
hn_arb_sleep.sv
hn_arb.sv
