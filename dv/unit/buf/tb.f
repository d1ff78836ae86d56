-I../../../rtl/common
../../../rtl/hn_pkg.sv
../../../rtl/common/hn_ram_1p.sv
../../../rtl/common/hn_rr_pick.sv
-F ../../../rtl/buf/buf.f
tb_hn_buf.sv
