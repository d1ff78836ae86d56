hn_trk_pkg.sv
hn_trk_tag_fifo.sv
hn_trk_free.sv
hn_trk_out.sv
hn_trk_abort_index.sv
hn_trk_admit.sv
hn_trk_update.sv
hn_trk_md.sv
hn_trk.sv
