[tasks]
prove_rsp prove
prove_count prove
prove_ram0 prove
prove_ram1 prove
prove_ram2 prove
prove_ram3 prove
prove_model0 prove
prove_model1 prove
prove_model2 prove
prove_model3 prove
prove_b prove
prove_c prove
prove_progress prove
prove_write prove
prove_write_count prove
ent_prove_rsp prove
ent_prove_count prove
ent_prove_ram0 prove
ent_prove_ram1 prove
ent_prove_ram2 prove
ent_prove_ram3 prove
ent_prove_model0 prove
ent_prove_model1 prove
ent_prove_model2 prove
ent_prove_model3 prove
ent_prove_b prove
ent_prove_c prove
ent_prove_progress prove
ent_prove_write prove
ent_prove_write_count prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 22
multiclock off

[engines]
prove_rsp: smtbmc yices
ent_prove_rsp: smtbmc yices
prove_count: smtbmc bitwuzla
ent_prove_count: smtbmc bitwuzla
prove_ram0: smtbmc bitwuzla
ent_prove_ram0: smtbmc bitwuzla
prove_ram1: smtbmc bitwuzla
ent_prove_ram1: smtbmc bitwuzla
prove_ram2: smtbmc bitwuzla
ent_prove_ram2: smtbmc bitwuzla
prove_ram3: smtbmc bitwuzla
ent_prove_ram3: smtbmc bitwuzla
prove_model0: smtbmc bitwuzla
ent_prove_model0: smtbmc bitwuzla
prove_model1: smtbmc bitwuzla
ent_prove_model1: smtbmc bitwuzla
prove_model2: smtbmc bitwuzla
ent_prove_model2: smtbmc bitwuzla
prove_model3: smtbmc bitwuzla
ent_prove_model3: smtbmc bitwuzla
prove_b: smtbmc yices
ent_prove_b: smtbmc yices
prove_c: smtbmc yices
ent_prove_c: smtbmc yices
prove_progress: smtbmc yices
ent_prove_progress: smtbmc yices
prove_write: smtbmc bitwuzla
ent_prove_write: smtbmc bitwuzla
prove_write_count: smtbmc bitwuzla
ent_prove_write_count: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove_rsp: read_slang -DHN_FV_GROUP=1 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_rsp: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=1 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_count: read_slang -DHN_FV_GROUP=6 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_count: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=6 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_ram0: read_slang -DHN_FV_GROUP=10 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_ram0: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=10 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_ram1: read_slang -DHN_FV_GROUP=11 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_ram1: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=11 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_ram2: read_slang -DHN_FV_GROUP=12 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_ram2: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=12 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_ram3: read_slang -DHN_FV_GROUP=13 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_ram3: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=13 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_model0: read_slang -DHN_FV_GROUP=20 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_model0: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=20 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_model1: read_slang -DHN_FV_GROUP=21 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_model1: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=21 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_model2: read_slang -DHN_FV_GROUP=22 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_model2: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=22 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_model3: read_slang -DHN_FV_GROUP=23 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_model3: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=23 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_b: read_slang -DHN_FV_GROUP=3 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_b: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=3 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_c: read_slang -DHN_FV_GROUP=4 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_c: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=4 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_progress: read_slang -DHN_FV_GROUP=5 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_progress: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=5 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_write: read_slang -DHN_FV_GROUP=9 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_write: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=9 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_write_count: read_slang -DHN_FV_GROUP=8 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_write_count: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=8 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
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
