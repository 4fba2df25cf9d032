SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules

TOP      := tn_l1d
RESET    := rst_ni
SIM_LIST := rtl/tn_l1d.f
SYN_LIST := rtl/tn_l1d_asap7.f
SDC      := syn/tn_l1d.sdc
BUILD    := build

# Unit testbenches that are linted with the design, as top:file-list
LINT_BENCHES := tn_ram_tb:dv/tb/unit/tn_ram_tb.f tn_ram_tb:dv/tb/unit/tn_ram_asap7_tb.f

VERILATOR ?= verilator
SLANG     ?= slang

# Assertions are left out of the Verilator lint, because the disable iff (!rst_ni) of every
# assertion makes Verilator report each asynchronous reset as SYNCASYNCNET. slang and the
# simulator still read them.
VERILATOR_LINT := --lint-only -Wall -DVERILATOR_LINT_ONLY
SLANG_LINT     := -q -Werror

.PHONY: all lint lint-lists lint-verilator lint-slang lint-benches test elab synth pnr model clean
all: lint test elab

# Simulator and synthesis rules: test, elab, synth, pnr
include tools/tools.mk

# LINT
lint: lint-lists lint-verilator lint-slang lint-benches

# Every listed file exists, and every source under rtl/ is in the lists of its builds.
lint-lists:
	@status=0; \
	for list in $(SIM_LIST) $(SYN_LIST); do \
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

lint-verilator:
	$(VERILATOR) $(VERILATOR_LINT) --top-module $(TOP) -f $(SIM_LIST)
	$(VERILATOR) $(VERILATOR_LINT) --top-module $(TOP) -f $(SYN_LIST)

lint-slang:
	$(SLANG) $(SLANG_LINT) --top $(TOP) -f $(SIM_LIST)
	$(SLANG) $(SLANG_LINT) --top $(TOP) -f $(SYN_LIST)

lint-benches:
	@for bench in $(LINT_BENCHES); do \
	  top=$${bench%%:*}; list=$${bench#*:}; \
	  echo "$(VERILATOR) $(VERILATOR_LINT) --timing --top-module $$top -f $$list"; \
	  $(VERILATOR) $(VERILATOR_LINT) --timing --top-module $$top -f $$list; \
	  echo "$(SLANG) $(SLANG_LINT) --top $$top -f $$list"; \
	  $(SLANG) $(SLANG_LINT) --top $$top -f $$list; \
	done

# PROTOCOL MODELS
model:
	$(MAKE) -C dv/protocol

clean:
	rm -rf $(BUILD)
