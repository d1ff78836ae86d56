hn_mport_slice.sv
hn_mport.sv
