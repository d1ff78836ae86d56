+incdir+../../../rtl/common
../../../rtl/hn_pkg.sv
../../../rtl/common/hn_fifo.sv
../../../rtl/common/hn_ram_1p.sv
../../../rtl/common/hn_ram_1r1w.sv
-F ../../../rtl/trk/trk.f
tb_hn_trk.sv
