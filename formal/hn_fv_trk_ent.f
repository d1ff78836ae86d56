+define+HN_ENTERPRISE
+define+HN_NUM_IOQ=3
+define+HN_NUM_TAGS=8
+incdir+../rtl/common
+incdir+.
../rtl/hn_pkg.sv
../rtl/common/hn_fifo.sv
../rtl/common/hn_ram_1r1w.sv
../rtl/common/hn_ram_1p.sv
../rtl/trk/hn_trk_pkg.sv
../rtl/trk/hn_trk_tag_fifo.sv
../rtl/trk/hn_trk_free.sv
../rtl/trk/hn_trk_out.sv
../rtl/trk/hn_trk_abort_index.sv
../rtl/trk/hn_trk_admit.sv
../rtl/trk/hn_trk_update.sv
../rtl/trk/hn_trk_md.sv
../rtl/trk/hn_trk.sv
hn_fv_pkg.sv
hn_fv_trk.sv
hn_fv_trk_sim.sv
tb_hn_fv_trk.sv
