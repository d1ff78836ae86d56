+incdir+../../../rtl/common
../../../rtl/hn_pkg.sv
../../../rtl/common/hn_ram_1r1w.sv
-F ../../../rtl/qm/qm.f
tb_hn_qm.sv
