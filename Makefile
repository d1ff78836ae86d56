# Build, lint and test entry points.

include tools/tools.mk

BUILD ?= build
BUILDS := boot enterprise
VERILATOR ?= verilator
SLANG ?= slang

RTL_F_boot := rtl/hn_boot.f
RTL_F_enterprise := rtl/hn_enterprise.f

# Every lint waiver, with its reason:
#  SYNCASYNCNET  rst_ni also appears in assertion disable clauses, which counts as a synchronous use
LINT_WAIVE := -Wno-SYNCASYNCNET

.PHONY: all lint elab test model mutants clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -F $(RTL_F_$*) --top-module hn_top
	$(SLANG) -F $(RTL_F_$*) --top hn_top -q

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(ELAB_LINT) --top hn_top -F $(RTL_F_$*)

test:
	SIM="$(SIM_RUN)" SIM_SEED_OPT="$(SIM_SEED_OPT)" SIM_TOP_OPT="$(SIM_TOP_OPT)" \
	  BUILD="$(abspath $(BUILD))/test" dv/run_tests.sh dv/tests.list

model:
	model/run.sh $(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
