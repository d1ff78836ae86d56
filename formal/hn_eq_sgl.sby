[tasks]
m09
m12

[options]
mode prove
depth 3
multiclock off

[engines]
smtbmc bitwuzla

[script]
m09: read_slang -DHN_ENTERPRISE -DSYNTHESIS -DHN_EQ_GATE=hn_prp_sgl_m09 -DHN_EQ_M09 --top hn_eq_sgl hn_pkg.sv hn_prp_pkg.sv hn_rr_pick.sv hn_ram_1r1w.sv hn_prp_sgl.sv hn_prp_sgl_m09.sv hn_eq_sgl.sv
m12: read_slang -DHN_ENTERPRISE -DSYNTHESIS -DHN_EQ_GATE=hn_prp_sgl_m12 -DHN_EQ_M12 --top hn_eq_sgl hn_pkg.sv hn_prp_pkg.sv hn_rr_pick.sv hn_ram_1r1w.sv hn_prp_sgl.sv hn_prp_sgl_m12.sv hn_eq_sgl.sv
prep -top hn_eq_sgl

[files]
src/hn_pkg.sv
src/hn_assert.svh
src/hn_ram_view.svh
src/hn_fv_assert.svh
src/hn_prp_pkg.sv
src/hn_rr_pick.sv
src/hn_ram_1r1w.sv
src/hn_prp_sgl.sv
m09: src/hn_prp_sgl_m09.sv
m12: src/hn_prp_sgl_m12.sv
src/hn_eq_sgl.sv
