hn_cmb.sv
