+define+HN_ENTERPRISE
+incdir+../rtl/common
+incdir+.
../rtl/hn_pkg.sv
../rtl/pi/hn_pi_pkg.sv
../rtl/pi/hn_pi_crc_line.sv
hn_fv_crc.sv
hn_fv_crc_sim.sv
tb_hn_fv_crc.sv
