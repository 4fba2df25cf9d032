# Rules that run Poppy (test) and gatesyn (elab, synth), included by the top-level Makefile.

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
# The synthesis build must hold no latch, combinational loop, undriven or multiply driven net.
elab:
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(SYN_LIST) 2>&1 \
	  | tee $(BUILD)/elab/lint.log

# SYNTHESIS
# Full size at 384 MHz, ASAP7 slow corner. Reports go to build/syn/; the run fails when the
# layout estimate of gatesyn (note FLOW-040) misses the clock.
synth:
	@if [ ! -d "$(PLATFORM_DIR)/lib" ]; then \
	  echo "synth: no ASAP7 platform at '$(PLATFORM_DIR)' (set FLOW_HOME or PLATFORM_DIR)"; exit 1; \
	fi
	mkdir -p $(BUILD)/syn
	$(GATESYN) tools/synth.tcl $(TOP) $(RESET) $(SYN_LIST) $(SDC) $(BUILD)/syn $(PLATFORM_DIR) $(JOBS) 2>&1 \
	  | tee $(BUILD)/syn/synth.log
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
UNIT      ?= tn_txn
UNIT_DIR   = $(PNR_BUILD)/$(UNIT)
UNIT_FLOW  = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(UNIT) WORK_HOME=$(CURDIR)/$(UNIT_DIR) \
             NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
             SYNTH_NETLIST_FILES=$(CURDIR)/$(UNIT_DIR)/syn/$(UNIT).v

.PHONY: pnr-unit
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	$(PYTHON) syn/check_layout.py --summary $(addprefix $(PNR_BUILD)/,$(PNR_UNITS)) || status=1; \
	exit $$status

pnr-unit:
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

# TOOL VERSIONS
.PHONY: tool-versions
tool-versions:
	@$(POPPY) --version
	@$(GATESYN) --version 2>&1 | head -1
	@$(LAYPNR) -version 2>&1 | head -1
	@$(EQCHECK) --version 2>&1 | head -1
