-I../../../rtl/common
../../../rtl/hn_pkg.sv
../../../rtl/common/hn_fifo.sv
../../../rtl/common/hn_ram_1p.sv
../../../rtl/common/hn_ram_1r1w.sv
../../../rtl/common/hn_rr_pick.sv
-F ../../../rtl/buf/buf.f
-F ../../../rtl/mport/mport.f
-F ../../../rtl/dma/dma.f
tb_hn_dma.sv
