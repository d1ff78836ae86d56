`verilator_config
// Coverage counts the design only. Paths reach rtl/ through the file lists' folders, so
// testbench and proof harness files are matched by name.
coverage_off -file "*/tb_*"
coverage_off -file "*/hn_fv_*"
