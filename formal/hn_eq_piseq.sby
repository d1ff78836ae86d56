[tasks]
m82_insert
m82_check

[options]
mode prove
depth 3
multiclock off

[engines]
smtbmc bitwuzla

[script]
m82_insert: read_slang -DHN_ENTERPRISE -DSYNTHESIS -DHN_EQ_GATE=hn_pi_seq_m82 -G Insert=1 --top hn_eq_piseq hn_pkg.sv hn_pi_pkg.sv hn_pi_seq.sv hn_pi_seq_m82.sv hn_eq_piseq.sv
m82_check: read_slang -DHN_ENTERPRISE -DSYNTHESIS -DHN_EQ_GATE=hn_pi_seq_m82 -G Insert=0 --top hn_eq_piseq hn_pkg.sv hn_pi_pkg.sv hn_pi_seq.sv hn_pi_seq_m82.sv hn_eq_piseq.sv
prep -top hn_eq_piseq

[files]
src/hn_pkg.sv
src/hn_assert.svh
src/hn_fv_assert.svh
src/hn_pi_pkg.sv
src/hn_pi_seq.sv
src/hn_pi_seq_m82.sv
src/hn_eq_piseq.sv
