# The project Makefile sets PNR_DESIGN, PNR_NETLIST, PNR_SDC, PNR_MACROS and
# PNR_HOOKS before the flow reads this file.
export DESIGN_NAME = hn_top
export DESIGN_NICKNAME = $(PNR_DESIGN)
export PLATFORM = asap7

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# MEMORY MACROS
# The macros have a typical corner only, so each corner reads the same model.
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The enterprise builds take a larger die, spread their cells further and leave
# 4 um channels around their macros, because the wires among the register files
# of the tracker and the completion engine do not fit in the room that the boot
# build's settings leave.
ifneq ($(filter enterprise enterprise_ioq64,$(PNR_DESIGN)),)
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.50
export MACRO_PLACE_HALO = 4 4
endif
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# TIMING REPAIR
# Hold is repaired to 10 ps in the boot build, because with no margin the
# routed wires took one write data pin of a register file macro in the fetch
# unit 2.2 ps below its hold time at BC.
ifeq ($(PNR_DESIGN),boot)
export HOLD_SLACK_MARGIN ?= 10
endif

# HOOKS
# The reset tree is built by repair_design after global placement, so the steps
# before it time data pins only.
export PRE_FLOORPLAN_TCL = $(PNR_HOOKS)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_HOOKS)/data_pins_only.tcl

# The port delays move from the virtual clock onto the clock tree before it is
# built, so that the WC and BC corners each time the ports with their own
# insertion delay.
export PRE_CTS_TCL = $(PNR_HOOKS)/ports_on_tree.tcl

# Worst slacks of each corner after the clock tree and after global routing
export POST_CTS_TCL = $(PNR_HOOKS)/corner_slacks.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_HOOKS)/corner_slacks.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOOKS)/figures.tcl
