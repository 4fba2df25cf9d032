SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules

TOP      := tn_l1d
RESET    := rst_ni
SIM_LIST := rtl/tn_l1d.f
SYN_LIST := rtl/tn_l1d_asap7.f
BENCH_LIST := dv/tb/tn_bench.f
SDC      := syn/tn_l1d.sdc
SYN_MARGIN := syn/tn_l1d_margin.sdc
BUILD    := build

# Unit testbenches and the gate-level reset check, linted with the design, as top:file-list
LINT_BENCHES := tn_ram_tb:dv/tb/unit/tn_ram_tb.f tn_ram_tb:dv/tb/unit/tn_ram_asap7_tb.f \
                tn_data_tb:dv/tb/unit/tn_data_tb.f tn_mshr_tb:dv/tb/unit/tn_mshr_tb.f \
                tn_conflict_tb:dv/tb/unit/tn_conflict_tb.f tn_wb_tb:dv/tb/unit/tn_wb_tb.f \
                tn_gate_reset_tb:dv/gate/tn_gate_reset_lint.f

# A unit testbench compiles the whole shared package and uses only its own unit's part of it,
# so unused package parameters are waived for the benches alone.
BENCH_WAIVERS := -Wno-UNUSEDPARAM

VERILATOR ?= verilator
SLANG     ?= slang

# Assertions are left out of the Verilator lint, because the disable iff (!rst_ni) of every
# assertion makes Verilator report each asynchronous reset as SYNCASYNCNET. slang and the
# simulator still read them.
VERILATOR_LINT := --lint-only -Wall -DVERILATOR_LINT_ONLY
SLANG_LINT     := -q -Werror

.PHONY: all lint lint-lists lint-verilator lint-slang lint-benches lint-budgets test elab synth pnr model coverage formal mutants clean
all: lint test elab

# Simulator and synthesis rules: test, elab, synth, pnr
include tools/tools.mk

# LINT
lint: lint-lists lint-verilator lint-slang lint-benches lint-budgets

# Every listed file exists, and every source under rtl/ is in the lists of its builds. The
# top-level testbench and the gate-level smoke test read the same BENCH_LIST.
lint-lists:
	@status=0; \
	for list in $(SIM_LIST) $(SYN_LIST) $(BENCH_LIST); do \
	  for file in $$(grep -v '^[+-]' $$list); do \
	    [ -f "$$file" ] || { echo "$$list: missing file $$file"; status=1; }; \
	  done; \
	done; \
	for file in $$(find rtl -name '*.sv' | sort); do \
	  case $$file in \
	    rtl/ram/asap7/*) lists="$(SYN_LIST)" ;; \
	    rtl/ram/*)       lists="$(SIM_LIST)" ;; \
	    *)               lists="$(SIM_LIST) $(SYN_LIST)" ;; \
	  esac; \
	  for list in $$lists; do \
	    grep -qxF "$$file" $$list || { echo "$$list: does not list $$file"; status=1; }; \
	  done; \
	done; \
	exit $$status

# The committed port budgets give every input that reaches a register its capture window
lint-budgets:
	$(PYTHON) syn/check_budgets.py

lint-verilator:
	$(VERILATOR) $(VERILATOR_LINT) --top-module $(TOP) -f $(SIM_LIST)
	$(VERILATOR) $(VERILATOR_LINT) --top-module $(TOP) -f $(SYN_LIST)

lint-slang:
	$(SLANG) $(SLANG_LINT) --top $(TOP) -f $(SIM_LIST)
	$(SLANG) $(SLANG_LINT) --top $(TOP) -f $(SYN_LIST)

lint-benches:
	@for bench in $(LINT_BENCHES); do \
	  top=$${bench%%:*}; list=$${bench#*:}; \
	  echo "$(VERILATOR) $(VERILATOR_LINT) $(BENCH_WAIVERS) --timing --top-module $$top -f $$list"; \
	  $(VERILATOR) $(VERILATOR_LINT) $(BENCH_WAIVERS) --timing --top-module $$top -f $$list; \
	  echo "$(SLANG) $(SLANG_LINT) --top $$top -f $$list"; \
	  $(SLANG) $(SLANG_LINT) --top $$top -f $$list; \
	done

# COVERAGE
# The top-level testbench is built once with line, branch and user coverage, then every
# tn_tb_top test of dv/tests.tsv runs on it. The report covers rtl/ only, less the points in
# dv/coverage/exclusions, and fails under 90% of lines or branches or on a missed cover point.
# The C++ build runs its own make with COV_JOBS jobs, outside any jobserver of ours, so that
# CI's two targets at a time do not leave it one job.
# Warnings do not stop this build: the testbench's width warnings and the tag unit's
# UNOPTFLAT stay in build/coverage/build.log. An error line in that log fails the target even
# where Verilator exits 0.
COV_DIR   := $(BUILD)/coverage
# The coverage build runs the longest tests three to four times slower than the simulator
# (smt_spurious_abort_rsx took 587 s on a loaded machine), so its runs get a longer limit.
COV_TIMEOUT ?= 1800
COV_JOBS  ?= $(JOBS)
COV_FLAGS := --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
             --output-split 20000 --output-split-cfuncs 2000 -CFLAGS -O1

coverage:
	mkdir -p $(COV_DIR)
	@start=$$(date +%s); \
	echo "$(VERILATOR) $(COV_FLAGS) -j $(COV_JOBS) --top-module tn_tb_top -f dv/tb/tn_tb.f --Mdir $(COV_DIR)/obj"; \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	  $(VERILATOR) $(COV_FLAGS) -j $(COV_JOBS) --top-module tn_tb_top -f dv/tb/tn_tb.f --Mdir $(COV_DIR)/obj \
	  -o Vtn_tb_top > $(COV_DIR)/build.log 2>&1 || { tail -30 $(COV_DIR)/build.log; exit 1; }; \
	if grep -E '^%(Error|Fatal)' $(COV_DIR)/build.log; then echo "coverage: build errors"; exit 1; fi; \
	[ -x $(COV_DIR)/obj/Vtn_tb_top ] || { echo "coverage: no binary in $(COV_DIR)/obj"; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(COV_DIR)/build_seconds
	python3 dv/coverage/coverage.py --binary $(COV_DIR)/obj/Vtn_tb_top --out $(COV_DIR) \
	  --jobs $(COV_JOBS) --timeout $(COV_TIMEOUT) --build-seconds $$(cat $(COV_DIR)/build_seconds)

# FORMAL
# One SymbiYosys job per unit, run from dv/formal, up to JOBS at a time. The jobs that need smaller sizes read a
# copy of tn_pkg made in build/formal, where the sby files look for it: tn_pkg_small.sv with
# the substitutions of tn_pkg_small.sed, and tn_pkg_tables.sv with those of tn_pkg_tables.sed
# as well. Every substitution must match once, so a renamed parameter stops the run. Any
# result other than PASS (a failure, an error, a time-out or an unknown) fails the target.
SBY           ?= sby
FORMAL_BUILD  := build/formal
FORMAL_PROOFS := tn_conflict tn_txn tn_wb tn_fabric tn_tag tn_lsu_smb tn_mshr_fb tn_mshr tn_lsu_ltt tn_lsu_pipe

formal:
	mkdir -p $(FORMAL_BUILD)
	rm -f $(FORMAL_BUILD)/*.result
	sed -f dv/formal/tn_pkg_small.sed rtl/pkg/tn_pkg.sv > $(FORMAL_BUILD)/tn_pkg_small.sv
	sed -f dv/formal/tn_pkg_small.sed -f dv/formal/tn_pkg_tables.sed rtl/pkg/tn_pkg.sv \
	  > $(FORMAL_BUILD)/tn_pkg_tables.sv
	@for copy in small:dv/formal/tn_pkg_small.sed \
	             tables:"dv/formal/tn_pkg_small.sed dv/formal/tn_pkg_tables.sed"; do \
	  name=$${copy%%:*}; scripts=$${copy#*:}; \
	  changed=$$(diff rtl/pkg/tn_pkg.sv $(FORMAL_BUILD)/tn_pkg_$$name.sv | grep -c '^>' || true); \
	  wanted=$$(cat $$scripts | grep -c .); \
	  [ "$$changed" -eq "$$wanted" ] || { \
	    echo "formal: $$changed of $$wanted substitutions matched in tn_pkg_$$name.sv"; exit 1; }; \
	done
	@for proof in $(FORMAL_PROOFS); do \
	  while [ "$$(jobs -rp | wc -l)" -ge "$(JOBS)" ]; do wait -n || true; done; \
	  ( start=$$(date +%s); \
	    if (cd dv/formal && $(SBY) -f --prefix ../../$(FORMAL_BUILD)/$$proof $$proof.sby \
	          > ../../$(FORMAL_BUILD)/$$proof.log 2>&1); then result=PASS; else result=FAIL; fi; \
	    echo "$$result $$(( $$(date +%s) - start ))" > $(FORMAL_BUILD)/$$proof.result ) & \
	done; \
	wait; \
	status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  read -r result seconds < $(FORMAL_BUILD)/$$proof.result || { result=FAIL; seconds=0; }; \
	  [ "$$result" = PASS ] || status=1; \
	  printf '%-12s %s in %d s\n' $$proof $$result $$seconds; \
	  grep -E 'DONE|failed assertion|ERROR' $(FORMAL_BUILD)/$$proof.log | sed 's/^SBY [0-9:]* /  /' || true; \
	done; \
	exit $$status

# MUTANTS
# Each row of dv/mutants/table.tsv is a deliberate test bug: it is planted in a copy of the
# tree under build/mutants/ and the test named in its row must fail on it.
mutants:
	JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) bash util/mutants/run.sh

# PROTOCOL MODELS
model:
	$(MAKE) -C dv/protocol

clean:
	rm -rf $(BUILD)
