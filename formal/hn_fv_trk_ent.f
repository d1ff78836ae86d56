+define+HN_ENTERPRISE
-F hn_fv_trk.f
../rtl/common/hn_ram_1p.sv
../rtl/trk/hn_trk_md.sv
