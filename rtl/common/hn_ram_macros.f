+incdir+.
+define+HN_RAM_MACROS
hn_ram_pkg.sv
hn_ram_macro.sv
hn_ram_array_1p.sv
hn_ram_array_1r1w.sv
