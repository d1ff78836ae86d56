-F ../../rtl/common/hn_ram_macros.f
-F ../macros/macros.f
+incdir+../../rtl/common
../../rtl/hn_pkg.sv
../../rtl/common/hn_fifo.sv
../../rtl/common/hn_ram_1r1w.sv
-F ../../rtl/fetch/fetch.f
tb_hn_fetch_replay.sv
