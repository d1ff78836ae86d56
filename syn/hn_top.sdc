# CLOCK
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk_i]

# The port delays are given against a virtual copy of clk, which stands for the
# registers on the far side. Their tree is taken to be as long as this block's
# own. Once the tree is built, layout measures the port delays from the clock
# pin of one register of this block (syn/pnr/ports_on_tree.tcl), so that the
# tree does not count against the ports at either corner.
create_clock -name clk_io -period $clk_period

# UNCERTAINTY
# Setup keeps 40 ps for the jitter of the clock source between two edges and
# 10 ps for the clock wires, which are estimated until routing. A hold check
# launches and captures on the same edge, so the jitter does not count there.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_io}]

# PORT DELAYS
# Every interface of the controller is registered on the far side, in the PCIe
# transaction layer, the FTL or the firmware CPU, so a quarter of the period is
# left to that side's wire and flop, and the hold window opens at 30 ps.
set in_max [expr {0.25 * $clk_period}]
set in_min 30
set out_max [expr {0.25 * $clk_period}]
set out_min 30

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max $in_max $data_inputs
set_input_delay -clock clk_io -min $in_min $data_inputs
set_output_delay -clock clk_io -max $out_max [all_outputs]
set_output_delay -clock clk_io -min $out_min [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# DESIGN RULES
# The slew limit of the cell library and a fan-out limit, so that synthesis builds
# the buffer trees of nets with many cell inputs rather than leaving them to layout,
# and the netlist's own timing sees them. Memory macro pins do not count as readers
# here, so the trees to them are left to layout.
set_max_transition 320 [current_design]
set_max_fanout 24 [current_design]

# EXCEPTIONS
# rst_ni is asserted asynchronously and released through hn_rst_sync, which
# retimes its rising edge to clk_i, so no path from the port has a clock relation.
set_false_path -from [get_ports rst_ni]
