# Build, lint and test entry points.

include tools/tools.mk

BUILD ?= build
BUILDS := boot enterprise
VERILATOR ?= verilator
SLANG ?= slang

RTL_F_boot := rtl/hn_boot.f
RTL_F_enterprise := rtl/hn_enterprise.f

# The configuration on the platform memory macros, read with the macro models
RTL_F_MACROS := -F rtl/common/hn_ram_macros.f
MACRO_MODELS_F := -F dv/macros/macros.f

# Every lint waiver, with its reason:
#  SYNCASYNCNET  rst_ni also appears in assertion disable clauses, which counts as a synchronous use
LINT_WAIVE := -Wno-SYNCASYNCNET

# Simulator command handed to the test, mutant and formal scripts. The test runner puts the
# seed of a +RANDOM_INIT=N row in place of @INIT_SEED@.
SIM_ENV = SIM="$(SIM_RUN)" SIM_SEED_OPT="$(SIM_SEED_OPT)" SIM_TOP_OPT="$(SIM_TOP_OPT)" \
          SIM_RUNTIME_FAIL="$(SIM_RUNTIME_FAIL)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)"

test: SIM_INIT_SEED = @INIT_SEED@

OPEN_TOOLS = $(VERILATOR) verilator_coverage $(SLANG) yosys sby eqy python3

.PHONY: all tools-check lint elab test coverage model synth formal mutants pnr clean

all: lint elab test

tools-check:
	@for tool in $(TEAM_TOOLS) $(OPEN_TOOLS); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool"; exit 1; }; \
	done

lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-macros-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -F $(RTL_F_$*) --top-module hn_top
	$(SLANG) -F $(RTL_F_$*) --top hn_top -q

lint-macros-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) $(RTL_F_MACROS) $(MACRO_MODELS_F) -F $(RTL_F_$*) \
	  --top-module hn_top
	$(SLANG) $(RTL_F_MACROS) $(MACRO_MODELS_F) -F $(RTL_F_$*) --top hn_top -q

elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-macros-,$(BUILDS))

elab-%:
	$(ELAB_LINT) --top hn_top -F $(RTL_F_$*)

# The macros are black boxes here, declared by their models.
elab-macros-%:
	$(ELAB_LINT) --top hn_top $(ELAB_MACRO_BOXES) $(RTL_F_MACROS) -F $(RTL_F_$*)

include syn/synth.mk

synth: $(addprefix synth-,$(SYN_RUNS))

synth-%:
	@mkdir -p $(BUILD)/syn/$*
	@echo "synthesizing $*, logs in $(BUILD)/syn/$*"
	@$(SYN_ENV) $(SYNTH_RUN) $(SYN_F_$*) $(BUILD)/syn/$* $(SYN_DEFINES_$*) \
	  > $(BUILD)/syn/$*/synth.log 2>&1 || { tail -n 20 $(BUILD)/syn/$*/synth.log; exit 1; }
	@$(SYN_ENV) $(SYNTH_TIMING) $(BUILD)/syn/$*/hn_top.v $(BUILD)/syn/$* \
	  > $(BUILD)/syn/$*/timing.log 2>&1 || { tail -n 20 $(BUILD)/syn/$*/timing.log; exit 1; }
	@echo "$*: $$(grep '^worst setup slack' $(BUILD)/syn/$*/timing.log)"
	@cat $(BUILD)/syn/$*/paths_summary.txt
	@cat $(BUILD)/syn/$*/units.txt
	@cat $(BUILD)/syn/$*/macros.txt

include syn/pnr/pnr.mk

test:
	$(SIM_ENV) BUILD="$(abspath $(BUILD))/test" dv/run_tests.sh dv/tests.list

# Line, branch and covergroup coverage of the whole list in Verilator, one build per configuration
# The rows on the memory macro models are left out, because the macro arrays differ from the
# flop arrays only inside the RAM wrappers. So are the wraps of the 65,536-entry queues, which
# take most of an hour in the coverage build (the shorter qwrap test wraps queues there), and
# the random read measurement runs 500 commands.
coverage:
	@mkdir -p $(BUILD)/coverage
	grep -v -e '_macro ' -e '^top_qwrap_max_' dv/tests.list | sed 's/+COUNT=20000/+COUNT=500/' \
	  > $(BUILD)/coverage/tests.list
	VERILATOR="$(VERILATOR)" BUILD="$(abspath $(BUILD))/coverage" dv/vlt_run.sh $(BUILD)/coverage/tests.list

# Units whose mutant rows run in CI: every unit whose own tests pass
MUTANT_UNITS ?= qctx arb fetch trk prp dma buf mport cmb cpl intr regs qm beif rst

mutants:
	$(SIM_ENV) BUILD="$(abspath $(BUILD))/mutants" dv/mutants/run.sh $(MUTANT_UNITS)

formal:
	$(SIM_ENV) BUILD="$(abspath $(BUILD))/formal" formal/run.sh

model:
	model/run.sh $(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
