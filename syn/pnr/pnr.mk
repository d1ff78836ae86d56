# LAYOUT
# Each placed design runs synthesis, the flow from the synthesis netlist to GDS,
# the report, the equivalence checks and two gate-level runs of the routed
# netlist. The enterprise builds add a gate-level run of a PI test.
PNR_DESIGNS = boot enterprise_ioq64 enterprise
PNR_STEPS = synth layout report equiv gate_smoke gate_xcheck
PNR_STEPS_enterprise_ioq64 = gate_pi
PNR_STEPS_enterprise = gate_pi
PNR_NUM_CORES ?= $(shell nproc)
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_RESULTS = $(PNR_DIR)/$*/results/asap7/$*/base
PNR_REPORTS = $(PNR_DIR)/$*/reports/asap7/$*/base

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_DIR)/$* \
  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_NUM_CORES) \
  PNR_DESIGN=$* PNR_NETLIST=$(abspath $(BUILD))/syn/$*/hn_top.v \
  PNR_SDC=$(abspath syn/hn_top.sdc) PNR_MACROS="$(SYN_MACROS)" PNR_HOOKS=$(abspath syn/pnr)

pnr: flow-check
	@mkdir -p $(PNR_DIR)
	@passed=0; failed=0; \
	for design_step in $(foreach d,$(PNR_DESIGNS),$(addprefix $(d):,$(PNR_STEPS) $(PNR_STEPS_$(d)))); do \
	    design=$${design_step%%:*}; step=$${design_step#*:}; \
	    log=$(PNR_DIR)/$$design-$$step.log; start=$$(date +%s); \
	    if $(MAKE) --no-print-directory pnr-$$step-$$design >$$log 2>&1; then \
	      passed=$$((passed + 1)); echo "PASS  $$design $$step ($$(($$(date +%s) - start))s)"; \
	    else \
	      failed=$$((failed + 1)); echo "FAIL  $$design $$step ($$(($$(date +%s) - start))s), log $$log"; \
	      tail -n 12 $$log | sed 's/^/    /'; \
	    fi; \
	    if [ $$step = report ]; then sed -n '/^  /p' $$log; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

pnr-synth-%: flow-check
	SYN_NUM_CORES=$(PNR_NUM_CORES) $(MAKE) --no-print-directory synth-$*

# The netlist and constraints go in as the flow's synthesis results, and -o
# keeps the flow from making them again.
pnr-layout-%: flow-check
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_RESULTS)
	cp $(BUILD)/syn/$*/hn_top.v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/hn_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish
	test -f $(PNR_RESULTS)/6_final.gds

# A design taken through global routing alone, for its congestion and its slack
# at both corners (grt_corners.rpt)
pnr-grt-%: flow-check
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_RESULTS)
	cp $(BUILD)/syn/$*/hn_top.v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/hn_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc grt
	cat $(PNR_REPORTS)/grt_corners.rpt

pnr-report-%: flow-check
	python3 syn/pnr/report.py $(PNR_REPORTS)

# EQUIVALENCE
# The design is too large to prove whole, so the RTL is proved unit by unit
# against the synthesis netlist written with the units as modules, and the flat
# netlists (the one the layout reads and the routed one) against that netlist,
# gate by gate with registers paired by name.
PNR_EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_EQUIV_UNITS = $(BUILD)/syn/$*/hn_top_units.v
PNR_EQUIV_JOBS ?= 3
PNR_EQUIV_ENV = $(SYN_ENV) EQUIV_JOBS=$(PNR_EQUIV_JOBS) EQUIV_THREADS=1 EQUIV_WALL_S=1800
PNR_EQUIV_GATES_ENV = LIB_FILES="$(SYN_LIB_FILES) $(SYN_MACRO_LIBS)" \
  EQUIV_THREADS=$(PNR_EQUIV_JOBS) EQUIV_WALL_S=3600

pnr-equiv-%: flow-check
	@status=0; \
	$(MAKE) --no-print-directory pnr-equiv_units-$* || status=1; \
	$(MAKE) --no-print-directory pnr-equiv_synth-$* || status=1; \
	$(MAKE) --no-print-directory pnr-equiv_layout-$* || status=1; \
	exit $$status

pnr-equiv_units-%: flow-check
	@$(PNR_EQUIV_ENV) $(EQUIV_RUN) units $(SYN_F_$*) $(PNR_EQUIV_UNITS) $(PNR_DIR)/equiv_$*/units \
	  $(SYN_DEFINES_$*)

pnr-equiv_synth-%: flow-check
	@$(PNR_EQUIV_GATES_ENV) $(EQUIV_RUN) gates $(PNR_EQUIV_UNITS) $(BUILD)/syn/$*/hn_top.v \
	  $(PNR_DIR)/equiv_$*/synth

pnr-equiv_layout-%: flow-check
	@$(PNR_EQUIV_GATES_ENV) $(EQUIV_RUN) gates $(PNR_EQUIV_UNITS) $(PNR_EQUIV_NETLIST) \
	  $(PNR_DIR)/equiv_$*/layout

# GATE LEVEL
# The routed netlist with the platform's cell models and the macro models, from
# unknown state: the smoke test on the top-level testbench, then the reset check
# of the control outputs, and in the enterprise build the PI test pi_checks. PNR_GATE_NETLIST can name the synthesis netlist instead.
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)
PNR_GATE_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_GATE_SIM = cd $(PNR_DIR)/gate_$* && $(SIM_RUN) $(SIM_GATE_OPT) -F $(abspath dv/gate/gate_$*.f) \
  $(PNR_GATE_NETLIST) $(PNR_CELL_MODELS) $(SIM_SEED_OPT) 1

pnr-gate_smoke-%: flow-check
	@mkdir -p $(PNR_DIR)/gate_$*
	$(PNR_GATE_SIM) $(SIM_TOP_OPT) tb_hn_top +TEST=smoke </dev/null >$(PNR_DIR)/gate_$*/smoke.log 2>&1; \
	  status=$$?; tail -n 5 $(PNR_DIR)/gate_$*/smoke.log; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $(PNR_DIR)/gate_$*/smoke.log

# The check failures, escapes and inserts of pi_checks, on the enterprise netlist
pnr-gate_pi-%: flow-check
	@mkdir -p $(PNR_DIR)/gate_$*
	$(PNR_GATE_SIM) $(SIM_TOP_OPT) tb_hn_top +TEST=pi_checks </dev/null >$(PNR_DIR)/gate_$*/pi_checks.log 2>&1; \
	  status=$$?; tail -n 5 $(PNR_DIR)/gate_$*/pi_checks.log; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $(PNR_DIR)/gate_$*/pi_checks.log

pnr-gate_xcheck-%: flow-check
	@mkdir -p $(PNR_DIR)/gate_$*
	$(PNR_GATE_SIM) $(SIM_TOP_OPT) tb_hn_xcheck </dev/null >$(PNR_DIR)/gate_$*/xcheck.log 2>&1; \
	  status=$$?; tail -n 5 $(PNR_DIR)/gate_$*/xcheck.log; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $(PNR_DIR)/gate_$*/xcheck.log

# Goes on from the last finished step of an earlier layout run
pnr-resume-%: flow-check
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish
	test -f $(PNR_RESULTS)/6_final.gds
