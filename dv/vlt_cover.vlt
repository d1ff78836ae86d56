`verilator_config
// Coverage counts the design only
coverage_off -file "*/dv/*"
coverage_off -file "*/formal/*"
