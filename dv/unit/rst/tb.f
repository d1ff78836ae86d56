+incdir+../../../rtl/common
../../../rtl/hn_pkg.sv
-F ../../../rtl/rst/rst.f
tb_hn_rst.sv
