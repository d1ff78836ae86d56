# A virtual clock has one latency for both corners, so once the tree is built the
# ports would lose the gap between the WC and BC insertion delays. The port delays
# move onto clk, measured from the clock pin of the register nearest the middle of
# the core, so that each corner times them with its own arrival there.

set virtual_clock clk_io
set block_clock clk

# REFERENCE REGISTER
set block [ord::get_db_block]
set core [$block getCoreArea]
set middle_x [expr {([$core xMin] + [$core xMax]) / 2}]
set middle_y [expr {([$core yMin] + [$core yMax]) / 2}]
set reference_pin ""
set best_distance ""
foreach pin [all_registers -clock [get_clocks $block_clock] -edge_triggered -clock_pins] {
  set inst [[sta::sta_to_db_pin $pin] getInst]
  if {[[$inst getMaster] isBlock]} continue
  lassign [$inst getLocation] x y
  set distance [expr {abs($x - $middle_x) + abs($y - $middle_y)}]
  if {$best_distance eq "" || $distance < $best_distance} {
    set best_distance $distance
    set reference_pin $pin
  }
}
if {$reference_pin eq ""} {
  error "no register on $block_clock to measure the port delays from"
}
puts "port delays measured from [get_full_name $reference_pin]"

# PORT DELAYS
# The delays are read back from the constraints as written, so the SDC stays the
# one place that gives them.
set constraints [file join $::env(OBJECTS_DIR) ports_before_tree.sdc]
write_sdc -no_timestamp $constraints
set handle [open $constraints]
set lines [split [read $handle] \n]
close $handle

set virtual_option "-clock \[get_clocks {$virtual_clock}\]"
set block_option "-clock \[get_clocks {$block_clock}\] -reference_pin \$reference_pin"
set moved {}
foreach line $lines {
  if {![regexp {^set_(input|output)_delay } $line]} continue
  if {[string first $virtual_option $line] < 0} continue
  lappend moved [string map [list $virtual_option $block_option] $line]
}
if {[llength $moved] == 0} {
  error "no port delay on $virtual_clock in $constraints"
}

unset_input_delay -clock [get_clocks $virtual_clock] [all_inputs]
unset_output_delay -clock [get_clocks $virtual_clock] [all_outputs]
foreach command $moved {
  eval $command
}
puts "[llength $moved] port delays moved from $virtual_clock to $block_clock"
