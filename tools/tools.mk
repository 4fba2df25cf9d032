# Rules that run Poppy (test, gate), gatesyn (elab, synth), laypnr (pnr) and eqcheck (equiv),
# included by the top-level Makefile.

POPPY        ?= poppy
GATESYN      ?= gatesyn
LAYPNR       ?= laypnr
EQCHECK      ?= eqcheck
PYTHON       ?= python3
JOBS         ?= $(shell nproc)
TEST_TIMEOUT ?= 600
TESTS        ?=
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7

# TEST
# Each top and file list is compiled once into a Poppy cache in build/sim/<top>/, then every test
# of dv/tests.tsv runs from it, up to JOBS at a time. TESTS picks tests by name pattern.
test:
	POPPY=$(POPPY) $(PYTHON) tools/run_tests.py --list dv/tests.tsv --build $(BUILD)/sim --dut $(TOP) \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(TESTS)

# ELABORATION CHECK
# The synthesis build must hold no latch, combinational loop, undriven or multiply driven net,
# and no array read whose index can pass the end (SV-276), where simulation and the netlist differ.
elab:
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(SYN_LIST) 2>&1 \
	  | tee $(BUILD)/elab/lint.log
	@if grep -q 'SV-276' $(BUILD)/elab/lint.log; then \
	  echo "elab: an array read can pass the end of its array (SV-276 in $(BUILD)/elab/lint.log)"; exit 1; \
	fi

# SYNTHESIS
# Full size at 384 MHz, ASAP7 slow corner, with the setup margin of SYN_MARGIN appended to the
# SDC. Reports go to build/syn/; the run fails when the layout estimate of gatesyn (note
# FLOW-040) misses the clock.
synth:
	@if [ ! -d "$(PLATFORM_DIR)/lib" ]; then \
	  echo "synth: no ASAP7 platform at '$(PLATFORM_DIR)' (set FLOW_HOME or PLATFORM_DIR)"; exit 1; \
	fi
	mkdir -p $(BUILD)/syn
	cat $(SDC) $(SYN_MARGIN) > $(BUILD)/syn/$(TOP)_synth.sdc
	$(GATESYN) tools/synth.tcl $(TOP) $(RESET) $(SYN_LIST) $(BUILD)/syn/$(TOP)_synth.sdc $(BUILD)/syn \
	  $(PLATFORM_DIR) $(JOBS) 2>&1 | tee $(BUILD)/syn/synth.log
	@grep 'FLOW-040' $(BUILD)/syn/synth.log | grep -q 'is met' || { \
	  echo "synth: the clock is not met by the layout estimate (see $(BUILD)/syn/paths.rpt)"; exit 1; }

# PLACE AND ROUTE
# tn_l1d is over 300,000 cells, so each unit is synthesized as its own top and laid out apart,
# by the stock OpenROAD-flow-scripts with laypnr in place of openroad, from syn/config.mk and
# syn/tn_l1d.sdc. Every unit runs even if one fails; syn/check_layout.py judges each from the
# flow's reports. Results go to build/pnr/<unit>/.
PNR_UNITS ?= tn_txn tn_fabric tn_regs tn_snoop tn_conflict tn_data tn_wb tn_pf tn_mshr tn_lsu tn_tag
PNR_CORES ?= 4
PNR_BUILD := $(BUILD)/pnr
UNIT      ?=
UNIT_DIR   = $(PNR_BUILD)/$(UNIT)
UNIT_FLOW  = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(UNIT) WORK_HOME=$(CURDIR)/$(UNIT_DIR) \
             NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
             SYNTH_NETLIST_FILES=$(CURDIR)/$(UNIT_DIR)/syn/$(UNIT).v \
             PRE_FLOORPLAN_TCL=$(CURDIR)/tools/align_clocks.tcl \
             PRE_GLOBAL_PLACE_TCL=$(CURDIR)/tools/corner_modes.tcl \
             PRE_RESIZE_TCL=$(CURDIR)/tools/corner_modes.tcl \
             PRE_CTS_TCL=$(CURDIR)/tools/corner_modes.tcl \
             PRE_GLOBAL_ROUTE_TCL=$(CURDIR)/tools/route_hook.tcl \
             POST_FINAL_REPORT_TCL=$(CURDIR)/tools/corners_hook.tcl

.PHONY: pnr-unit
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	$(PYTHON) syn/check_layout.py --summary $(addprefix $(PNR_BUILD)/,$(PNR_UNITS)) || status=1; \
	exit $$status

pnr-unit:
	@if [ -z "$(UNIT)" ]; then echo "pnr-unit: name the unit, as in UNIT=tn_regs"; exit 1; fi
	@if [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: no OpenROAD-flow-scripts at '$(FLOW_HOME)' (set FLOW_HOME)"; exit 1; \
	fi
	rm -rf $(UNIT_DIR)
	mkdir -p $(UNIT_DIR)/syn
	@start=$$(date +%s); \
	echo "pnr: $(UNIT): synthesis"; \
	$(GATESYN) tools/synth.tcl $(UNIT) $(RESET) $(SYN_LIST) $(SDC) $(UNIT_DIR)/syn $(PLATFORM_DIR) \
	  $(PNR_CORES) $(UNIT_DIR)/syn/stages > $(UNIT_DIR)/syn/synth.log 2>&1 || { \
	  echo "pnr: $(UNIT): synthesis failed (see $(UNIT_DIR)/syn/synth.log)"; exit 1; }; \
	echo "pnr: $(UNIT): layout"; \
	$(UNIT_FLOW) > $(UNIT_DIR)/flow.log 2>&1 || { \
	  echo "pnr: $(UNIT): the flow failed (see $(UNIT_DIR)/flow.log)"; \
	  echo $$(( $$(date +%s) - start )) > $(UNIT_DIR)/wall_seconds; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(UNIT_DIR)/wall_seconds; \
	echo "pnr: $(UNIT): $$(cat $(UNIT_DIR)/wall_seconds) s"
	$(PYTHON) syn/check_layout.py $(UNIT_DIR)

# EQUIVALENCE
# eqcheck proves the routed netlist of each unit of make pnr equal to its RTL, with the stages of
# that unit's synthesis as hints. Only exit 0 passes. Results go to build/equiv/<unit>/.
EQ_UNITS ?= $(PNR_UNITS)

.PHONY: equiv
equiv:
	@status=0; \
	for unit in $(EQ_UNITS); do \
	  GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) bash tools/equiv.sh $$unit $(PNR_BUILD)/$$unit \
	    $(BUILD)/equiv/$$unit $(SYN_LIST) $(PLATFORM_DIR) || status=1; \
	done; \
	exit $$status

# GATE-LEVEL SIMULATION
# The netlist of make synth runs in Poppy from unknown values, zero delay, with the platform's
# cell models and our macro models: the smoke test of the top-level testbench, and the reset
# check of dv/gate. dv/gate/make_shell.py renames the netlist's top and wraps it in the RTL's
# port types. A run passes on exit 0, TEST PASSED and no ERROR, FATAL or TEST FAILED line.
GATE_BUILD  := $(BUILD)/gate
CELL_MODELS  = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
               $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_SIM     = $(POPPY) sim -nospecify --timescale 1ns/1ps --threads 1 \
               $(GATE_BUILD)/tn_l1d_gate.sv $(GATE_BUILD)/tn_l1d_netlist.v $(CELL_MODELS)
GATE_RUNS   := smoke:tn_tb_top:dv/gate/tn_gate_smoke.f:11:+TEST=smoke+SEED=11 \
               reset:tn_gate_reset_tb:dv/gate/tn_gate_reset.f:1:

.PHONY: gate
gate:
	@if [ ! -f "$(BUILD)/syn/$(TOP).v" ]; then echo "gate: no netlist $(BUILD)/syn/$(TOP).v (run make synth)"; exit 1; fi
	@if [ ! -f "$(PLATFORM_DIR)/verilog/stdcell/empty.v" ]; then echo "gate: no cell models in '$(PLATFORM_DIR)'"; exit 1; fi
	mkdir -p $(GATE_BUILD)
	$(PYTHON) dv/gate/make_shell.py --rtl rtl/top/$(TOP).sv --netlist $(BUILD)/syn/$(TOP).v \
	  --shell-out $(GATE_BUILD)/tn_l1d_gate.sv --netlist-out $(GATE_BUILD)/tn_l1d_netlist.v
	@status=0; \
	for run in $(GATE_RUNS); do \
	  IFS=: read -r name top list seed plusargs <<< "$$run"; \
	  log=$(GATE_BUILD)/$$name.log; start=$$(date +%s); \
	  echo "$(GATE_SIM) -f $$list --top $$top --seed $$seed $${plusargs//+/ +}"; \
	  code=0; $(GATE_SIM) -f $$list --top $$top --seed $$seed $${plusargs//+/ +} > $$log 2>&1 || code=$$?; \
	  if [ $$code -eq 0 ] && grep -q '^TEST PASSED' $$log && ! grep -qE 'TEST FAILED|ERROR|FATAL' $$log; then \
	    result=pass; else result=FAIL; status=1; fi; \
	  echo "gate: $$name $$result (exit $$code, $$(( $$(date +%s) - start )) s, $$log)"; \
	done; \
	exit $$status

# TOOL VERSIONS
.PHONY: tool-versions
tool-versions:
	@$(POPPY) --version
	@$(GATESYN) --version 2>&1 | head -1
	@$(LAYPNR) -version 2>&1 | head -1
	@$(EQCHECK) --version 2>&1 | head -1

# PORT BUDGETS
# Each unit of PNR_UNITS is synthesized alone under the present SDC, syn/feedthroughs.tcl lists
# its paths from inputs to outputs and the times it needs on its ports in laypnr, and
# syn/budgets.py writes syn/tn_l1d.sdc from that list. The syntheses go to build/budgets/<unit>/.
BUDGET_BUILD := $(BUILD)/budgets
BUDGET_LIST   = $(CURDIR)/$(BUDGET_BUILD)/feedthroughs.txt

.PHONY: budgets
budgets:
	@if [ ! -d "$(PLATFORM_DIR)/lib" ]; then \
	  echo "budgets: no ASAP7 platform at '$(PLATFORM_DIR)' (set FLOW_HOME or PLATFORM_DIR)"; exit 1; \
	fi
	rm -rf $(BUDGET_BUILD)
	mkdir -p $(BUDGET_BUILD)
	echo "# Generated by make budgets: syn/feedthroughs.tcl on the netlist of each unit's synthesis." \
	  > $(BUDGET_LIST)
	@for unit in $(PNR_UNITS); do \
	  echo "budgets: $$unit"; \
	  mkdir -p $(BUDGET_BUILD)/$$unit; \
	  $(GATESYN) tools/synth.tcl $$unit $(RESET) $(SYN_LIST) $(SDC) $(BUDGET_BUILD)/$$unit $(PLATFORM_DIR) \
	    $(PNR_CORES) > $(BUDGET_BUILD)/$$unit/synth.log 2>&1 || { \
	    echo "budgets: $$unit: synthesis failed (see $(BUDGET_BUILD)/$$unit/synth.log)"; exit 1; }; \
	  UNIT=$$unit NETLIST=$(BUDGET_BUILD)/$$unit/$$unit.v PLATFORM_DIR=$(PLATFORM_DIR) FEEDTHROUGH_FILE=$(BUDGET_LIST) \
	    $(LAYPNR) -no_splash -exit syn/feedthroughs.tcl > $(BUDGET_BUILD)/$$unit/feedthroughs.log 2>&1; \
	  tail -1 $(BUDGET_LIST) | grep -qx "end $$unit" || { \
	    echo "budgets: $$unit: no path list (see $(BUDGET_BUILD)/$$unit/feedthroughs.log)"; exit 1; }; \
	done
	cp $(BUDGET_LIST) syn/feedthroughs.txt
	$(PYTHON) syn/budgets.py --summary
