+incdir+../../../rtl/common
../../../rtl/hn_pkg.sv
-F ../../../rtl/arb/arb.f
tb_hn_arb.sv
