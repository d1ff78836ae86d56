hn_beif_pkg.sv
hn_beif_nsfmt.sv
hn_beif_part.sv
hn_beif_fncfg.sv
hn_beif_apb.sv
hn_beif.sv
