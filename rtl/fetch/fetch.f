hn_fetch_pkg.sv
hn_fetch_rob.sv
hn_fetch_bind.sv
hn_fetch_room.sv
hn_fetch_claim.sv
hn_fetch_disp.sv
hn_fetch.sv
