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

[options]
bmc: mode bmc
bmc: depth 18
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
prep -top hn_fv_trk
bmc: chformal -assert -remove c:*inv_*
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
../rtl/trk/hn_trk_pkg.sv
../rtl/trk/hn_trk_tag_fifo.sv
../rtl/trk/hn_trk_free.sv
../rtl/trk/hn_trk_out.sv
../rtl/trk/hn_trk_abort_index.sv
../rtl/trk/hn_trk_admit.sv
../rtl/trk/hn_trk_update.sv
../rtl/trk/hn_trk.sv
hn_fv_assert.svh
hn_fv_pkg.sv
hn_fv_trk.sv
