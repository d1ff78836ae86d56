hn_cpl_pkg.sv
hn_cpl_wait.sv
hn_cpl.sv
