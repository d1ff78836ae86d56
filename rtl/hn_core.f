+incdir+common
hn_pkg.sv
common/hn_fifo.sv
common/hn_ram_1p.sv
common/hn_ram_1r1w.sv
common/hn_rst_sync.sv
common/hn_rr_pick.sv
common/hn_win_null.sv
-F regs/regs.f
-F rst/rst.f
-F qctx/qctx.f
-F arb/arb.f
-F fetch/fetch.f
-F trk/trk.f
-F qm/qm.f
-F prp/prp.f
-F pi/pi.f
-F dma/dma.f
-F buf/buf.f
-F mport/mport.f
-F cmb/cmb.f
-F cpl/cpl.f
-F intr/intr.f
-F beif/beif.f
hn_top.sv
