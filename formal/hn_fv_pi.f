+define+HN_ENTERPRISE
+define+HN_NUM_IOQ=3
+define+HN_NUM_TAGS=8
+incdir+../rtl/common
+incdir+.
../rtl/hn_pkg.sv
../rtl/common/hn_rr_pick.sv
../rtl/common/hn_fifo.sv
../rtl/common/hn_ram_1r1w.sv
../rtl/pi/hn_pi_pkg.sv
../rtl/pi/hn_pi_crc_line.sv
../rtl/pi/hn_pi_seq.sv
../rtl/pi/hn_pi_pass.sv
../rtl/pi/hn_pi_lane.sv
../rtl/pi/hn_pi.sv
hn_fv_pi_pkg.sv
hn_fv_pi.sv
hn_fv_pi_sim.sv
tb_hn_fv_pi.sv
