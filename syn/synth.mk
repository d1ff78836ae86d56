# ASAP7 slow corner, regular threshold cells
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM

SYN_LIB_FILES = $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_TECH_LEF = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
SYN_SC_LEF = $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYN_DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Memory macros that the RAM wrappers choose from. Their Liberty files come last,
# after the cells that set the units, and have a typical corner only.
SYN_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64
SYN_MACRO_LIBS = $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
SYN_MACRO_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
SYN_NUM_CORES ?= $(shell nproc)

# Handed to the scripts under the OpenROAD flow's names, for this step alone
SYN_ENV = LIB_FILES="$(SYN_LIB_FILES) $(SYN_MACRO_LIBS)" \
          ADDITIONAL_LEFS="$(SYN_MACRO_LEFS)" \
          TECH_LEF="$(SYN_TECH_LEF)" \
          SC_LEF="$(SYN_SC_LEF)" \
          LAYER_PARASITICS_FILE="$(PLATFORM_DIR)/setRC.tcl" \
          DONT_USE_CELLS="$(SYN_DONT_USE_CELLS)" \
          SDC_FILE=syn/hn_top.sdc \
          NUM_CORES=$(SYN_NUM_CORES)

# Builds that are synthesized, and the size that is placed and routed. Each list
# selects the memory macros (HN_RAM_MACROS) for arrays over 4,096 bits.
SYN_RUNS = boot enterprise_ioq64 enterprise
SYN_F_boot = syn/hn_boot.f
SYN_F_enterprise_ioq64 = syn/hn_enterprise.f
SYN_F_enterprise = syn/hn_enterprise.f
SYN_DEFINES_enterprise_ioq64 = HN_NUM_IOQ=64

# FLOW ENVIRONMENT
# Synthesis and layout read the platform and the flow from FLOW_HOME. The check
# runs before either, so a missing setting stops the run with its name rather
# than with a file the tools cannot read.
.PHONY: flow-check
flow-check:
	@if [ -z "$(FLOW_HOME)" ]; then \
	  echo "FLOW_HOME is not set: it must name the flow folder of OpenROAD-flow-scripts," \
	    "which holds Makefile and platforms/asap7"; exit 1; fi
	@if [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "FLOW_HOME ($(FLOW_HOME)) holds no Makefile of OpenROAD-flow-scripts"; exit 1; fi
	@for file in $(SYN_LIB_FILES) $(SYN_MACRO_LIBS) $(SYN_TECH_LEF) $(SYN_SC_LEF) \
	    $(SYN_MACRO_LEFS) $(PLATFORM_DIR)/setRC.tcl; do \
	  [ -f "$$file" ] || { echo "PLATFORM_DIR ($(PLATFORM_DIR)) lacks $$file of the ASAP7" \
	    "platform: set FLOW_HOME, or PLATFORM_DIR, to a flow that holds it"; exit 1; }; \
	done
