hn_mport_slice.sv
hn_mport_arb.sv
hn_mport.sv
