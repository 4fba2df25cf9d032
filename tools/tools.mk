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
pnr:
	@echo "pnr: place and route is not set up yet (tools/README.rst)"; exit 1

# TOOL VERSIONS
.PHONY: tool-versions
tool-versions:
	@$(POPPY) --version
	@$(GATESYN) --version 2>&1 | head -1
	@$(LAYPNR) -version 2>&1 | head -1
	@$(EQCHECK) --version 2>&1 | head -1
