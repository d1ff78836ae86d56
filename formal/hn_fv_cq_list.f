+define+HN_ENTERPRISE
+define+HN_NUM_IOQ=3
+define+HN_NUM_TAGS=8
+incdir+../rtl/common
+incdir+.
../rtl/hn_pkg.sv
../rtl/common/hn_ram_1r1w.sv
../rtl/common/hn_rr_pick.sv
../rtl/qctx/hn_qctx_pkg.sv
../rtl/qctx/hn_qctx_init.sv
../rtl/qctx/hn_qctx_walk_view.sv
../rtl/qctx/hn_qctx_walk_step.sv
../rtl/qctx/hn_qctx_walk_ctl.sv
../rtl/qctx/hn_qctx_pick.sv
../rtl/qctx/hn_qctx_cqpipe.sv
hn_fv_pkg.sv
hn_fv_cq_list_pkg.sv
hn_fv_cq_list.sv
hn_fv_cq_list_sim.sv
tb_hn_fv_cq_list.sv
