[tasks]
prove_ring prove
prove_tags prove
prove_write prove
prove_older prove
prove_order prove
prove_sqhd prove
cover_deep
ent_prove_ring ent_prove
ent_prove_tags ent_prove
ent_prove_write ent_prove
ent_prove_older ent_prove
ent_prove_order ent_prove
ent_prove_sqhd ent_prove
ent_prove_page ent_prove
ent_cover

[options]
prove: mode prove
prove_ring: depth 3
prove_tags: depth 4
prove_write: depth 4
prove_older: depth 2
prove_order: depth 2
prove_sqhd: depth 2
ent_prove: mode prove
ent_prove_ring: depth 3
ent_prove_tags: depth 4
ent_prove_write: depth 4
ent_prove_older: depth 2
ent_prove_order: depth 2
ent_prove_sqhd: depth 2
ent_prove_page: depth 2
cover_deep: mode cover
cover_deep: depth 28
ent_cover: mode cover
ent_cover: depth 23
multiclock off

[engines]
prove: smtbmc bitwuzla
cover_deep: smtbmc yices
ent_prove: smtbmc bitwuzla
ent_cover: smtbmc yices

[script]
prove_ring: read_slang -DHN_FV_CPL_GROUP=5 -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
prove_tags: read_slang -DHN_FV_CPL_GROUP=6 -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
prove_write: read_slang -DHN_FV_CPL_GROUP=7 -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
prove_older: read_slang -DHN_FV_CPL_GROUP=8 -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
prove_order: read_slang -DHN_FV_CPL_GROUP=9 -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
prove_sqhd: read_slang -DHN_FV_CPL_GROUP=10 -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
cover_deep: read_slang -DHN_FV_SMALL -DHN_FV_DEEP -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
ent_prove_ring: read_slang -DHN_FV_CPL_GROUP=5 -DHN_ENTERPRISE -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
ent_prove_tags: read_slang -DHN_FV_CPL_GROUP=6 -DHN_ENTERPRISE -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
ent_prove_write: read_slang -DHN_FV_CPL_GROUP=7 -DHN_ENTERPRISE -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
ent_prove_older: read_slang -DHN_FV_CPL_GROUP=8 -DHN_ENTERPRISE -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
ent_prove_order: read_slang -DHN_FV_CPL_GROUP=9 -DHN_ENTERPRISE -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
ent_prove_sqhd: read_slang -DHN_FV_CPL_GROUP=10 -DHN_ENTERPRISE -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
ent_prove_page: read_slang -DHN_FV_CPL_GROUP=11 -DHN_ENTERPRISE -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
ent_cover: read_slang -DHN_FV_SMALL -DHN_FV_PAGE_DEEP -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
prep -top hn_fv_cpl
chformal -assert -remove hn_cpl hn_cpl_wait hn_fifo hn_ram_1r1w hn_rr_pick
cover_deep: chformal -assert -remove
cover_deep: opt_clean
ent_cover: chformal -assert -remove
ent_cover: opt_clean
setundef -init -zero

[files]
../rtl/hn_pkg.sv
../rtl/common/hn_assert.svh
../rtl/common/hn_ram_view.svh
../rtl/common/hn_fifo.sv
../rtl/common/hn_ram_1r1w.sv
../rtl/common/hn_rr_pick.sv
../rtl/cpl/hn_cpl_pkg.sv
../rtl/cpl/hn_cpl_wait.sv
../rtl/cpl/hn_cpl.sv
hn_fv_assert.svh
hn_fv_cpl_pkg.sv
hn_fv_cpl.sv
