[tasks]
bmc_post bmc
bmc_entry bmc
bmc_after bmc
cover

[options]
bmc: mode bmc
bmc_post: depth 12
bmc_entry: depth 12
bmc_after: depth 15
cover: mode cover
cover: depth 10
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc_post: read_slang -DHN_FV_CPL_GROUP=1 -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
bmc_entry: read_slang -DHN_FV_CPL_GROUP=2 -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
bmc_after: read_slang -DHN_FV_CPL_GROUP=3 -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
cover: read_slang -DHN_FV_SMALL -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DFORMAL --top hn_fv_cpl hn_pkg.sv hn_fifo.sv hn_ram_1r1w.sv hn_rr_pick.sv hn_cpl_pkg.sv hn_cpl_wait.sv hn_cpl.sv hn_fv_cpl_pkg.sv hn_fv_cpl.sv
prep -top hn_fv_cpl
chformal -assert -remove hn_cpl hn_cpl_wait hn_fifo hn_ram_1r1w hn_rr_pick
cover: chformal -assert -remove
cover: opt_clean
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
