hn_arb_pkg.sv
hn_arb.sv
