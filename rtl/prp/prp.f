hn_prp_pkg.sv
hn_prp_fill.sv
hn_prp_free.sv
hn_prp_expand.sv
hn_prp_sgl.sv
hn_prp_cache.sv
hn_prp_host.sv
hn_prp_map.sv
hn_prp.sv
