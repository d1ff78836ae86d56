+define+HN_NETLIST
+incdir+../../rtl/common
+incdir+../tb
../../rtl/hn_pkg.sv
-F ../macros/macros.f
../tb/tb_hn_pkg.sv
../tb/tb_hn_host_mem.sv
../tb/tb_hn_ftl.sv
../tb/tb_hn_fw.sv
../tb/tb_hn_msix.sv
../tb/tb_hn_cover.sv
../tb/tb_hn_top.sv
tb_hn_xcheck.sv
