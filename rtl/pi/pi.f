hn_pi_pkg.sv
hn_pi_crc_line.sv
hn_pi_seq.sv
hn_pi_pass.sv
hn_pi_lane.sv
hn_pi.sv
