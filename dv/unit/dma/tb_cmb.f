-I../../../rtl/common
+define+HN_ENTERPRISE
../../../rtl/hn_pkg.sv
../../../rtl/common/hn_fifo.sv
../../../rtl/common/hn_ram_1p.sv
../../../rtl/common/hn_rr_pick.sv
-F ../../../rtl/mport/mport.f
-F ../../../rtl/cmb/cmb.f
tb_hn_cmb.sv
