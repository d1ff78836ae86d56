[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 17
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_trk hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_trk_pkg.sv hn_trk_tag_fifo.sv hn_trk_free.sv hn_trk_out.sv hn_trk_abort_index.sv hn_trk_admit.sv hn_trk_update.sv hn_trk.sv hn_fv_pkg.sv hn_fv_trk.sv
prep -top hn_fv_trk
cover: chformal -assert -remove
cover: opt_clean

[files]
../rtl/hn_pkg.sv
../rtl/common/hn_assert.svh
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
