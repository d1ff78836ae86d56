-F ../../rtl/common/hn_ram_macros.f
-F ../macros/macros.f
-F ../../rtl/hn_boot.f
+incdir+../../rtl/common
+incdir+../../dv/tb
../../dv/tb/tb_hn_pkg.sv
../../dv/tb/tb_hn_host_mem.sv
../../dv/tb/tb_hn_ftl.sv
../../dv/tb/tb_hn_fw.sv
../../dv/tb/tb_hn_msix.sv
../../dv/tb/tb_hn_cover.sv
../../dv/tb/tb_hn_top.sv
