-I../../../rtl/common
../../../rtl/hn_pkg.sv
-F ../../../rtl/dma/dma.f
tb_hn_dma_pace.sv
