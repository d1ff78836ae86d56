[tasks]
bmc
bmc_inv
cover
twice
prove_list prove
prove_state prove
prove_count prove
prove_out prove
prove_offer prove
ent_bmc
ent_cover
ent_prove_list prove ent
ent_prove_state prove ent
ent_prove_count prove ent
ent_prove_out prove ent
ent_prove_offer prove ent
ent_prove_md prove ent

[options]
bmc: mode bmc
bmc: depth 18
ent_bmc: mode bmc
ent_bmc: depth 18
ent_cover: mode cover
ent_cover: depth 21
bmc_inv: mode bmc
bmc_inv: depth 12
cover: mode cover
cover: depth 17
twice: mode bmc
twice: depth 40
prove: mode prove
prove: depth 2
multiclock off

[engines]
bmc: abc bmc3
bmc_inv: abc bmc3
cover: smtbmc boolector
twice: abc bmc3
prove_list: smtbmc bitwuzla
prove_state: smtbmc bitwuzla
prove_count: smtbmc bitwuzla
prove_out: smtbmc bitwuzla
prove_offer: smtbmc bitwuzla
ent_bmc: abc bmc3
ent_cover: smtbmc boolector
ent: smtbmc bitwuzla

[script]
bmc: read_slang -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
bmc_inv: read_slang -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
cover: read_slang -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
twice: read_slang -DHN_FV_TWICE_PROBE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
prove_list: read_slang -DHN_FV_GROUP=1 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
prove_state: read_slang -DHN_FV_GROUP=2 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
prove_count: read_slang -DHN_FV_GROUP=3 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
prove_out: read_slang -DHN_FV_GROUP=4 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
prove_offer: read_slang -DHN_FV_GROUP=5 -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
ent_bmc: read_slang -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_ram_1p.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk_md.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
ent_cover: read_slang -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_ram_1p.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk_md.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
ent_prove_list: read_slang -DHN_FV_GROUP=1 -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_ram_1p.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk_md.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
ent_prove_state: read_slang -DHN_FV_GROUP=2 -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_ram_1p.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk_md.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
ent_prove_count: read_slang -DHN_FV_GROUP=3 -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_ram_1p.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk_md.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
ent_prove_out: read_slang -DHN_FV_GROUP=4 -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_ram_1p.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk_md.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
ent_prove_offer: read_slang -DHN_FV_GROUP=5 -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_ram_1p.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk_md.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
ent_prove_md: read_slang -DHN_FV_GROUP=6 -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_ram_1p.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk_md.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
prep -top hn_fv_trk
bmc: chformal -assert -remove c:*inv_*
ent_bmc: chformal -assert -remove c:*inv_*
ent_cover: chformal -assert -remove
ent_cover: opt_clean
bmc_inv: chformal -assert -remove c:* c:*inv_* %d
cover: chformal -assert -remove
cover: opt_clean
twice: chformal -assert -remove c:*_g.*

[files]
../rtl/hn_pkg.sv
../rtl/common/hn_assert.svh
../rtl/common/hn_ram_view.svh
../rtl/common/hn_fifo.sv
../rtl/common/hn_ram_1r1w.sv
../rtl/common/hn_ram_1p.sv
../rtl/trk/hn_trk_pkg.sv
../rtl/trk/hn_trk_tag_fifo.sv
../rtl/trk/hn_trk_free.sv
../rtl/trk/hn_trk_out.sv
../rtl/trk/hn_trk_abort_index.sv
../rtl/trk/hn_trk_admit.sv
../rtl/trk/hn_trk_update.sv
../rtl/trk/hn_trk_md.sv
../rtl/trk/hn_trk.sv
hn_fv_assert.svh
hn_fv_pkg.sv
hn_fv_trk.sv
