hn_qctx_pkg.sv
hn_qctx_init.sv
hn_qctx_walk_view.sv
hn_qctx_walk_step.sv
hn_qctx_walk_ctl.sv
hn_qctx_pick.sv
hn_qctx_sqpipe.sv
hn_qctx_cqpipe.sv
hn_qctx_pagewalk.sv
hn_qctx.sv
