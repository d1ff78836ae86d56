hn_qm_pkg.sv
hn_qm_check.sv
hn_qm_walk.sv
hn_qm_queue.sv
hn_qm_req.sv
hn_qm.sv
