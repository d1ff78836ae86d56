[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 22
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prep -top hn_fv_cq

[files]
../rtl/hn_pkg.sv
../rtl/common/hn_assert.svh
../rtl/common/hn_ram_1r1w.sv
../rtl/common/hn_rr_pick.sv
../rtl/qctx/hn_qctx_pkg.sv
../rtl/qctx/hn_qctx_init.sv
../rtl/qctx/hn_qctx_walk_view.sv
../rtl/qctx/hn_qctx_walk_step.sv
../rtl/qctx/hn_qctx_walk_ctl.sv
../rtl/qctx/hn_qctx_pick.sv
../rtl/qctx/hn_qctx_cqpipe.sv
hn_fv_assert.svh
hn_fv_pkg.sv
hn_fv_cq.sv
