+incdir+../../../rtl/common
../../../rtl/hn_pkg.sv
../../../rtl/common/hn_fifo.sv
../../../rtl/common/hn_ram_1r1w.sv
../../../rtl/common/hn_rr_pick.sv
-F ../../../rtl/pi/pi.f
tb_hn_pi_pkg.sv
tb_hn_pi.sv
