[tasks]
prove

[options]
mode prove
depth 2

[engines]
abc collapse; strash; pdr

[script]
read_slang -DHN_ENTERPRISE -DFORMAL --top hn_fv_crc hn_pkg.sv hn_pi_pkg.sv hn_pi_crc_line.sv hn_fv_crc.sv
prep -top hn_fv_crc

[files]
../rtl/hn_pkg.sv
../rtl/common/hn_assert.svh
../rtl/pi/hn_pi_pkg.sv
../rtl/pi/hn_pi_crc_line.sv
hn_fv_assert.svh
hn_fv_crc.sv
