+incdir+../../../rtl/common
../../../rtl/hn_pkg.sv
-F ../../../rtl/regs/regs.f
./tb_hn_regs.sv
