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
          SIM_RUNTIME_FAIL="$(SIM_RUNTIME_FAIL)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" \
          SIM_CACHE_OPT="$(SIM_CACHE_OPT)"

test test-release: SIM_INIT_SEED = @INIT_SEED@

OPEN_TOOLS = $(VERILATOR) verilator_coverage $(SLANG) yosys sby eqy python3

.PHONY: all tools-check lint elab test test-release coverage model synth formal formal-release \
  mutants release pnr clean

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

synth-%: flow-check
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

# The tests that run before each release only
test-release:
	$(SIM_ENV) BUILD="$(abspath $(BUILD))/test-release" dv/run_tests.sh dv/release_tests.list

# Line, branch and covergroup coverage of both lists in Verilator, one build per configuration
# The rows on the memory macro models are left out, because the macro arrays differ from the
# flop arrays only inside the RAM wrappers. So are the wraps of the 65,536-entry queues, which
# take most of an hour in the coverage build (the shorter qwrap test wraps queues there), and
# the full random read measurement, whose shorter row runs 500 commands here. The 533-cycle
# sequential write rows run 16 commands here.
coverage:
	@mkdir -p $(BUILD)/coverage
	cat dv/tests.list dv/release_tests.list \
	  | grep -v -e '_macro ' -e '^top_qwrap_max_' -e '^top_perf_rand_read_full_' \
	  | sed -e '/^top_perf_rand_read_/s/+COUNT=[0-9]*/+COUNT=500/' \
	    -e '/^top_perf_seq_write_533_/s/+COUNT=[0-9]*/+COUNT=16/' > $(BUILD)/coverage/tests.list
	VERILATOR="$(VERILATOR)" BUILD="$(abspath $(BUILD))/coverage" dv/vlt_run.sh $(BUILD)/coverage/tests.list

# Units whose mutant rows run in CI: every unit whose own tests pass
MUTANT_UNITS ?= qctx arb fetch trk prp dma buf mport cmb cpl intr regs qm beif rst pi

mutants:
	$(SIM_ENV) BUILD="$(abspath $(BUILD))/mutants" dv/mutants/run.sh $(MUTANT_UNITS)

formal:
	$(SIM_ENV) FORMAL_SET=ci BUILD="$(abspath $(BUILD))/formal" formal/run.sh

formal-release:
	$(SIM_ENV) FORMAL_SET=all BUILD="$(abspath $(BUILD))/formal-release" formal/run.sh

# What CI leaves out, run on every release commit. Each target runs even when one before it
# failed, and the release fails if any did.
RELEASE_TARGETS := test-release formal-release coverage

release:
	@failed=""; \
	for target in $(RELEASE_TARGETS); do \
	  $(MAKE) --no-print-directory $$target || failed="$$failed $$target"; \
	done; \
	if [ -n "$$failed" ]; then echo "release checks failed:$$failed"; exit 1; fi; \
	echo "release checks passed: $(RELEASE_TARGETS)"

model:
	model/run.sh $(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
