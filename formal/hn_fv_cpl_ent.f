+define+HN_NUM_IOQ=3
+define+HN_NUM_TAGS=8
+define+HN_ENTERPRISE
+incdir+../rtl/common
+incdir+.
../rtl/hn_pkg.sv
../rtl/common/hn_fifo.sv
../rtl/common/hn_ram_1r1w.sv
../rtl/common/hn_rr_pick.sv
../rtl/cpl/hn_cpl_pkg.sv
../rtl/cpl/hn_cpl_wait.sv
../rtl/cpl/hn_cpl.sv
hn_fv_cpl_pkg.sv
hn_fv_cpl.sv
hn_fv_cpl_sim.sv
tb_hn_fv_cpl.sv
tb_hn_fv_cpl_ent.sv
