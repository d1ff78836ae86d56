# ARGUMENTS
lassign $argv filelist outdir
set defines [lrange $argv 2 end]

set top hn_top
set unit_modules {hn_regs hn_rst hn_qctx hn_arb hn_fetch hn_trk hn_qm hn_prp hn_dma hn_buf
                  hn_mport hn_cmb hn_cpl hn_intr hn_beif}

# The RAM wrappers are left as black boxes until they map to macros, so arrays
# over 4,096 bits are never built from flops. Each set of parameters is its own box.
# Synthesis can only guess the times at their pins, so a Liberty model with the
# pin timing of the platform's fakeram7 macros (218 ps from clock to read data,
# 50 ps setup) is written beside the netlist for the timing run.
set ram_boxes {hn_ram_1p hn_ram_1r1w}
set ram_clock_to_data 218
set ram_setup 50

file mkdir $outdir

# FILE LISTS
proc read_filelist {path sources_var incdirs_var} {
  upvar $sources_var sources $incdirs_var incdirs
  set dir [file dirname $path]
  set fh [open $path]
  set text [read $fh]
  close $fh
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {$word eq "-F" || $word eq "-f"} {
        incr i
        read_filelist [file join $dir [lindex $words $i]] sources incdirs
      } elseif {[string match +incdir+* $word]} {
        foreach inc [lrange [split $word +] 2 end] {
          if {$inc ne ""} { lappend incdirs [file join $dir $inc] }
        }
      } elseif {[string match +define+* $word]} {
        foreach def [lrange [split $word +] 2 end] {
          if {$def ne ""} { lappend ::defines $def }
        }
      } else {
        lappend sources [file join $dir $word]
      }
    }
  }
}

set sources {}
set incdirs {}
read_filelist $filelist sources incdirs

# RAM BOX MODELS
proc write_box_liberty {boxes_file lib_file clock_to_data setup} {
  set fh [open $boxes_file]
  set lines [split [read $fh] \n]
  close $fh

  set cells {}
  set widths {}
  foreach line $lines {
    if {[regexp {^module\s+(\S+)\(} $line -> cell]} {
      set pins {}
    } elseif {[regexp {^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);} $line -> dir msb pin]} {
      set width [expr {$msb eq "" ? 0 : $msb + 1}]
      if {$width > 0 && $width ni $widths} { lappend widths $width }
      lappend pins [list $dir $width $pin]
    } elseif {[regexp {^endmodule} $line]} {
      lappend cells [list $cell $pins]
    }
  }

  set out [open $lib_file w]
  puts $out "library (hn_ram_boxes) \{"
  puts $out "  delay_model : table_lookup;"
  puts $out "  time_unit : \"1ps\";"
  puts $out "  voltage_unit : \"1V\";"
  puts $out "  current_unit : \"1mA\";"
  puts $out "  pulling_resistance_unit : \"1kohm\";"
  puts $out "  leakage_power_unit : \"1nW\";"
  puts $out "  capacitive_load_unit (1, ff);"
  puts $out "  nom_process : 1;"
  puts $out "  nom_voltage : 0.63;"
  puts $out "  nom_temperature : 100;"
  foreach width $widths {
    puts $out "  type (bus_$width) \{"
    puts $out "    base_type : array;"
    puts $out "    data_type : bit;"
    puts $out "    bit_width : $width;"
    puts $out "    bit_from : [expr {$width - 1}];"
    puts $out "    bit_to : 0;"
    puts $out "    downto : true;"
    puts $out "  \}"
  }
  foreach entry $cells {
    lassign $entry cell pins
    puts $out "  cell ($cell) \{"
    puts $out "    area : 0;"
    foreach pin $pins {
      lassign $pin dir width name
      if {$width > 0} {
        puts $out "    bus ($name) \{"
        puts $out "      bus_type : bus_$width;"
      } else {
        puts $out "    pin ($name) \{"
      }
      puts $out "      direction : $dir;"
      if {$name eq "clk_i"} {
        puts $out "      clock : true;"
        puts $out "      capacitance : 1.0;"
      } elseif {$name eq "rst_ni"} {
        puts $out "      capacitance : 1.0;"
      } elseif {$dir eq "input"} {
        puts $out "      capacitance : 1.0;"
        puts $out "      timing () \{"
        puts $out "        related_pin : \"clk_i\";"
        puts $out "        timing_type : setup_rising;"
        puts $out "        rise_constraint (scalar) \{ values (\"$setup\"); \}"
        puts $out "        fall_constraint (scalar) \{ values (\"$setup\"); \}"
        puts $out "      \}"
      } else {
        puts $out "      timing () \{"
        puts $out "        related_pin : \"clk_i\";"
        puts $out "        timing_type : rising_edge;"
        puts $out "        cell_rise (scalar) \{ values (\"$clock_to_data\"); \}"
        puts $out "        cell_fall (scalar) \{ values (\"$clock_to_data\"); \}"
        puts $out "        rise_transition (scalar) \{ values (\"20\"); \}"
        puts $out "        fall_transition (scalar) \{ values (\"20\"); \}"
        puts $out "      \}"
      }
      puts $out "    \}"
    }
    puts $out "  \}"
  }
  puts $out "\}"
  close $out
}

# LIBRARIES
# Taken from the OpenROAD flow's variables, which syn/synth.mk sets.
read_liberty {*}$env(LIB_FILES)
if {[info exists env(DONT_USE_CELLS)]} {
  set_dont_use -quiet $env(DONT_USE_CELLS)
}
read_lef $env(TECH_LEF) {*}$env(SC_LEF)
if {[info exists env(LAYER_PARASITICS_FILE)]} {
  flow_source $env(LAYER_PARASITICS_FILE)
}

# DESIGN
set rtl_options [list -top $top -ignore_assertions -boxes_by_parameters]
foreach inc $incdirs { lappend rtl_options -include $inc }
foreach def $defines { lappend rtl_options -define $def }
foreach box $ram_boxes { lappend rtl_options -blackbox $box }
read_rtl {*}$rtl_options {*}$sources

# The reference is written only for the ports of the boxes.
write_reference $outdir/ram_boxes_ref.v
write_box_liberty $outdir/ram_boxes_ref.v.boxes $outdir/ram_boxes.lib \
    $ram_clock_to_data $ram_setup
file delete $outdir/ram_boxes_ref.v

# The boot build has no CMB.
if {"HN_ENTERPRISE" ni $defines} {
  set unit_modules [lsearch -all -inline -not $unit_modules hn_cmb]
}
set_keep_hierarchy -in_place {*}$unit_modules
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count [expr {[info exists env(NUM_CORES)] ? $env(NUM_CORES) : 4}]

read_sdc $env(SDC_FILE)

# SYNTHESIS
synthesize -effort medium

# RESULTS
# The netlist is flat, with the unit in each name, so the timing run can read it
# as written.
write_netlist -flat -paths $outdir/$top.v
report_results > $outdir/results.txt
report_cell_usage > $outdir/cells.txt
report_estimate -path_count 4 > $outdir/estimate.txt
