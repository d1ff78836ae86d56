+define+HN_ENTERPRISE
-F hn_fv_cpl.f
tb_hn_fv_cpl_ent.sv
