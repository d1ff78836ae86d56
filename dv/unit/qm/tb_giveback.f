+incdir+../../../rtl/common
../../../rtl/hn_pkg.sv
../../../rtl/common/hn_fifo.sv
../../../rtl/common/hn_ram_1r1w.sv
../../../rtl/common/hn_rr_pick.sv
-F ../../../rtl/qctx/qctx.f
-F ../../../rtl/fetch/fetch.f
-F ../../../rtl/qm/qm.f
tb_hn_giveback.sv
