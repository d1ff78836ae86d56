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
prove_s prove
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
ent_prove_s prove
ent_prove_c prove
ent_prove_progress prove
ent_prove_write prove
ent_prove_write_count prove
cover
list_prove_rsp prove list
list_prove_walk prove list
list_prove_b prove list
list_prove_b_model prove list
list_prove_s prove list
list_prove_s_model prove list
list_prove_c prove list
list_prove_count prove list
list_prove_step prove list
list_prove_write_count prove list
list_prove_write prove list
list_prove_ram0 prove list
list_prove_ram1 prove list
list_prove_ram2 prove list
list_prove_ram3 prove list
list_prove_model0 prove list
list_prove_model1 prove list
list_prove_model2 prove list
list_prove_model3 prove list
list_prove_walk0 prove list
list_prove_walk1 prove list
list_prove_walk2 prove list
list_prove_walk3 prove list
list_cover listcov list

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 22
multiclock off
listcov: mode cover
listcov: depth 24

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
prove_s: smtbmc yices
ent_prove_b: smtbmc yices
ent_prove_s: smtbmc yices
prove_c: smtbmc yices
ent_prove_c: smtbmc yices
prove_progress: smtbmc yices
ent_prove_progress: smtbmc yices
prove_write: smtbmc bitwuzla
ent_prove_write: smtbmc bitwuzla
prove_write_count: smtbmc bitwuzla
ent_prove_write_count: smtbmc bitwuzla
cover: smtbmc yices
list_prove_rsp: smtbmc yices
list_prove_walk: smtbmc yices
list_prove_b: smtbmc yices
list_prove_b_model: smtbmc yices
list_prove_s: smtbmc yices
list_prove_s_model: smtbmc yices
list_prove_c: smtbmc yices
list_prove_count: smtbmc bitwuzla
list_prove_step: smtbmc yices
list_prove_write_count: smtbmc bitwuzla
list_prove_write: smtbmc bitwuzla
list_prove_ram0: smtbmc bitwuzla
list_prove_ram1: smtbmc bitwuzla
list_prove_ram2: smtbmc bitwuzla
list_prove_ram3: smtbmc bitwuzla
list_prove_model0: smtbmc bitwuzla
list_prove_model1: smtbmc bitwuzla
list_prove_model2: smtbmc bitwuzla
list_prove_model3: smtbmc bitwuzla
list_prove_walk0: smtbmc bitwuzla
list_prove_walk1: smtbmc bitwuzla
list_prove_walk2: smtbmc bitwuzla
list_prove_walk3: smtbmc bitwuzla
list_cover: smtbmc yices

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
prove_s: read_slang -DHN_FV_GROUP=2 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_b: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=3 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_s: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=2 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_c: read_slang -DHN_FV_GROUP=4 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_c: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=4 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_progress: read_slang -DHN_FV_GROUP=5 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_progress: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=5 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_write: read_slang -DHN_FV_GROUP=9 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_write: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=9 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
prove_write_count: read_slang -DHN_FV_GROUP=8 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
ent_prove_write_count: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=8 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
cover: read_slang -DHN_FV_COVER_SIZES -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq.sv
list_prove_rsp: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=1 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_walk: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=2 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_b: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=3 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_b_model: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=5 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_s: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=14 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_s_model: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=15 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_c: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=4 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_count: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=6 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_step: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=7 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_write_count: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=8 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_write: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=9 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_ram0: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=10 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_ram1: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=11 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_ram2: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=12 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_ram3: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=13 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_model0: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=20 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_model1: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=21 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_model2: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=22 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_model3: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=23 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_walk0: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=30 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_walk1: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=31 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_walk2: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=32 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_prove_walk3: read_slang -DHN_ENTERPRISE -DHN_FV_GROUP=33 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
list_cover: read_slang -DHN_ENTERPRISE -DHN_FV_COVER_SIZES -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cq_list hn_pkg.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_qctx_pkg.sv hn_qctx_init.sv hn_qctx_walk_view.sv hn_qctx_walk_step.sv hn_qctx_walk_ctl.sv hn_qctx_pick.sv hn_qctx_cqpipe.sv hn_fv_pkg.sv hn_fv_cq_list_pkg.sv hn_fv_cq_list.sv
~list: prep -top hn_fv_cq
list: prep -top hn_fv_cq_list
cover: chformal -assert -remove
cover: opt_clean
listcov: chformal -assert -remove
listcov: opt_clean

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
hn_fv_cq_list_pkg.sv
hn_fv_cq_list.sv
