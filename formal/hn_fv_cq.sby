[tasks]
prove_rsp prove
prove_count prove
prove_ram prove
prove_model prove
prove_b prove
prove_c prove
prove_progress prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 22
multiclock off

[engines]
prove_rsp: smtbmc yices
prove_b: smtbmc yices
prove_c: smtbmc yices
prove_progress: smtbmc yices
cover: smtbmc yices
prove_count: smtbmc bitwuzla
prove_ram: smtbmc bitwuzla
prove_model: smtbmc bitwuzla

[script]
prove_rsp: read_slang -DHN_FV_GROUP=1 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_count: read_slang -DHN_FV_GROUP=6 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_ram: read_slang -DHN_FV_GROUP=2 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_model: read_slang -DHN_FV_GROUP=7 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_b: read_slang -DHN_FV_GROUP=3 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_c: read_slang -DHN_FV_GROUP=4 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_progress: read_slang -DHN_FV_GROUP=5 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
cover: read_slang -DHN_FV_COVER_SIZES -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prep -top hn_fv_cq
cover: chformal -assert -remove
cover: opt_clean

[files]
../rtl/hn_pkg.sv
../rtl/common/hn_assert.svh
../rtl/common/hn_ram_view.svh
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
