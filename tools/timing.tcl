# ARGUMENTS
lassign $argv netlist outdir

set top hn_top
# A unit inside another comes before it: the PI part of the tracker record.
set units {u_regs u_rst u_qctx u_arb u_fetch u_trk.g_pi.u_md u_trk u_qm u_prp u_dma u_buf
           u_mport g_cmb.u_cmb u_cpl u_intr u_beif g_pi.u_pi}
set path_count 20
set unit_path_count 3

# DESIGN
read_liberty {*}$env(LIB_FILES)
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

# MACRO INPUT NETS
# Synthesis counts no macro pin as a reader, so it builds no buffer tree on a net
# that reaches many macro inputs and leaves it to layout. Such a net (more than
# macro_tree_pins macro inputs) is taken as ideal, and each path to its macro pins
# pays the delay of the tree that layout will build: macro_tree_stage ps a stage of
# eight readers.
set macro_pattern {fake*}
set macro_tree_pins 4
set macro_tree_stage 40
set macro_net_pins [dict create]
foreach cell [get_cells -quiet -filter "ref_name =~ $macro_pattern" *] {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
    if {[regexp {/(clk|rclk|wclk)$} [get_full_name $pin]]} continue
    foreach net [get_nets -quiet -of_objects $pin] {
      dict lappend macro_net_pins [get_full_name $net] $pin
    }
  }
}
set tree_nets 0
dict for {net pins} $macro_net_pins {
  set count [llength $pins]
  if {$count <= $macro_tree_pins} continue
  set stages [expr {int(ceil(log($count) / log(8)))}]
  set_ideal_net [get_nets $net]
  set_path_margin -to $pins [expr {$stages * $macro_tree_stage}]
  incr tree_nets
}
puts "macro input nets: $tree_nets taken as buffered by layout"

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
# Endpoints are register data pins, outputs and the input pins of the memory macros
# but their clocks.
set endpoints [concat [all_registers -data_pins] [all_outputs]]
foreach cell [get_cells -quiet -filter "ref_name =~ $macro_pattern" *] {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
    if {![regexp {/(clk|rclk|wclk)$} [get_full_name $pin]]} { lappend endpoints $pin }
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
  if {[string match $macro_pattern [get_property $cell ref_name]]} { incr ram_count($unit) }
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
puts $fh [format "%-16s %8s %6s %10s %9s" unit cells macros endpoints slack_ps]
foreach unit [concat $units top] {
  if {$cell_count($unit) == 0} continue
  set sorted [lsort -real -index 0 $unit_slacks($unit)]
  set worst [expr {[llength $sorted] ? [format %.0f [lindex $sorted 0 0]] : "none"}]
  puts $fh [format "%-16s %8d %6d %10d %9s" $unit $cell_count($unit) $ram_count($unit) \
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

# MACROS
# Count of each memory macro, and the worst slack at its inputs and from its outputs.
set macro_counts [dict create]
foreach cell [get_cells -quiet -filter "ref_name =~ $macro_pattern" *] {
  dict incr macro_counts [get_property $cell ref_name]
}
set fh [open $outdir/macros.txt w]
puts $fh [format "%-22s %6s" macro count]
set total 0
foreach name [lsort [dict keys $macro_counts]] {
  puts $fh [format "%-22s %6d" $name [dict get $macro_counts $name]]
  incr total [dict get $macro_counts $name]
}
puts $fh [format "%-22s %6d" total $total]
close $fh

report_results > $outdir/timing.txt
puts "worst setup slack: [format %.0f [worst_slack -max]] ps"
