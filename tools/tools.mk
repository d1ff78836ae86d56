# Commands of the project's tools, kept apart so the Makefile stays tool-neutral.

# Simulator: FILELIST, TOP and SEED come from the caller
SIM_RUN = poppy sim
SIM_SEED_OPT = --seed
SIM_TOP_OPT = --top
SIM_RANDOM_INIT = --two-state=random:$(SIM_INIT_SEED) --two-state-module hn_top

# Compiled images of one file list and option set are kept in a folder and reused
SIM_CACHE_OPT = --cache

# Structural check of the elaborated design. On the memory macros each macro is a
# black box, declared by its model.
ELAB_LINT = gatesyn lint --rules chip --no-latches
ELAB_MACRO_BOXES = --ours dv/macros/tb_hn_macro_ram.sv --ours dv/macros/tb_hn_macro_regfile.sv \
  $(foreach model,$(wildcard dv/macros/fake*.sv),--ours $(model) --blackbox $(notdir $(model:.sv=)))

# Synthesis, then the timing of its netlist: FILELIST OUTDIR [NAME=VALUE ..],
# and NETLIST OUTDIR
SYNTH = gatesyn
SYNTH_RUN = $(SYNTH) tools/synth.tcl
SYNTH_TIMING = $(SYNTH) tools/timing.tcl

# A simulation failed at run time, not at compile time, when its log has one of these
SIM_RUNTIME_FAIL = ^(ERROR|FATAL):

# Commands every CI target needs
TEAM_TOOLS = poppy gatesyn

# Layout: the OpenROAD executable that the flow runs
LAYOUT_EXE = $(shell command -v laypnr)

# Gate-level simulation: cell models without their specify blocks
SIM_GATE_OPT = -nospecify

# Equivalence checks: units FILELIST NETLIST WORKDIR [DEFINE ..], and gates GOLDEN
# CANDIDATE WORKDIR (see the script)
EQUIV_RUN = tools/eqcheck.sh

# Commands the layout target needs
PNR_TOOLS = gatesyn laypnr poppy eqcheck
