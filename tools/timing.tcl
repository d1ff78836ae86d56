# ARGUMENTS
lassign $argv netlist ram_lib outdir

set top hn_top
set units {u_regs u_rst u_qctx u_arb u_fetch u_trk u_qm u_prp u_dma u_buf u_mport
           g_cmb.u_cmb u_cpl u_intr u_beif}
set path_count 20
set unit_path_count 3

# DESIGN
read_liberty {*}$env(LIB_FILES)
read_liberty $ram_lib
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $env(SDC_FILE)

# RESET TREE
# Synthesis leaves the reset tree to layout, so the synchronized reset drives
# thousands of pins from one cell. Its nets, through buffers and inverters, are
# taken as ideal until the tree is built.
set reset_nets {}
set pending [get_pins -quiet -of_objects [get_cells -quiet {u_rst_sync.sync_q*}] \
    -filter "direction == output"]
while {[llength $pending]} {
  set pin [lindex $pending 0]
  set pending [lrange $pending 1 end]
  foreach net [get_nets -quiet -of_objects $pin] {
    if {[get_full_name $net] in $reset_nets} continue
    lappend reset_nets [get_full_name $net]
    foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
      set cell [get_cells -quiet -of_objects $load]
      if {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
        lappend pending {*}[get_pins -quiet -of_objects $cell -filter "direction == output"]
      }
    }
  }
}
if {[llength $reset_nets]} {
  set_ideal_network [get_nets $reset_nets]
}
puts "reset tree: [llength $reset_nets] nets taken as ideal"

proc unit_of {name} {
  foreach unit $::units {
    if {[string first "$unit/" $name] == 0 || [string first "$unit." $name] == 0} {
      return $unit
    }
  }
  return top
}

# One line a path: slack, logic cells between start and end, start and end.
proc summarize_paths {report summary} {
  set fh [open $report]
  set lines [split [read $fh] \n]
  close $fh
  set out [open $summary w]
  puts $out [format "%8s %6s  %s" slack_ps depth "startpoint -> endpoint"]
  set end ""
  foreach line $lines {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      set depth 0
    } elseif {[regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
    } elseif {[regexp {\s->\s} $line] && ![regexp {/(CLK|clk_i) -> } $line] && $end ne ""} {
      incr depth
    } elseif {[regexp {arrival at} $line] && $end ne ""} {
      puts $out [format "%8.0f %6d  %s -> %s" $slack $depth $start $end]
      set end ""
    }
  }
  close $out
}

# WORST PATHS
report_checks -path_count $path_count > $outdir/paths.txt
summarize_paths $outdir/paths.txt $outdir/paths_summary.txt

# UNITS
# Endpoints are register data pins, outputs and the data pins of the RAM boxes.
set endpoints [concat [all_registers -data_pins] [all_outputs]]
foreach cell [get_cells -quiet -filter "ref_name =~ hn_ram_*" *] {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
    if {![regexp {/(clk_i|rst_ni)(\[|$)} [get_full_name $pin]]} { lappend endpoints $pin }
  }
}

foreach unit [concat $units top] {
  set cell_count($unit) 0
  set ram_count($unit) 0
  set unit_slacks($unit) {}
}
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  incr cell_count($unit)
  if {[string match hn_ram_* [get_property $cell ref_name]]} { incr ram_count($unit) }
}

set seen [dict create]
foreach pin $endpoints {
  set name [get_full_name $pin]
  if {[dict exists $seen $name]} continue
  dict set seen $name 1
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} continue
  lappend unit_slacks([unit_of $name]) [list $slack $pin]
}

set fh [open $outdir/units.txt w]
puts $fh [format "%-12s %8s %6s %10s %9s" unit cells rams endpoints slack_ps]
foreach unit [concat $units top] {
  if {$cell_count($unit) == 0} continue
  set sorted [lsort -real -index 0 $unit_slacks($unit)]
  set worst [expr {[llength $sorted] ? [format %.0f [lindex $sorted 0 0]] : "none"}]
  puts $fh [format "%-12s %8d %6d %10d %9s" $unit $cell_count($unit) $ram_count($unit) \
      [llength $sorted] $worst]

  if {[llength $sorted] == 0} continue
  # One endpoint per register, whatever its bit.
  set pins {}
  set registers {}
  foreach entry $sorted {
    set pin [lindex $entry 1]
    regsub -all {\[\d+\]|\$\S*$} [get_full_name $pin] {} register
    if {$register in $registers} continue
    lappend registers $register
    lappend pins $pin
    if {[llength $pins] == $unit_path_count} break
  }
  set name [string map {. _} $unit]
  report_checks -to $pins -path_count $unit_path_count > $outdir/paths_$name.txt
  summarize_paths $outdir/paths_$name.txt $outdir/paths_${name}_summary.txt
}
close $fh

report_results > $outdir/timing.txt
puts "worst setup slack: [format %.0f [worst_slack -max]] ps"
