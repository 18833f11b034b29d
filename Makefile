# =============================================================================
# Makefile : lint, test, elab, model and synthesis targets
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
JOBS       ?= $(shell nproc)
export TMPDIR ?= /tmp

UNITS      := $(notdir $(wildcard dv/unit/*))
SIM_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -j $(JOBS) -O2 -CFLAGS -O1

TOP_F      := rtl/mc_top_duplex.f
TOP        := mc_top_duplex

.PHONY: all lint test elab model unit top synth pnr clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped top
# -----------------------------------------------------------------------------

lint:
	$(VERILATOR) --lint-only -Wall -f $(TOP_F) --top-module $(TOP)
	slang -q -f $(TOP_F) --top $(TOP)

# -----------------------------------------------------------------------------
# Elab: Yosys finds no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Unit tests: dv/unit/<u>/files.f names the sources, top module tb_<u>
# -----------------------------------------------------------------------------

$(BUILD)/unit/%/Vtb: dv/unit/%/files.f $(wildcard rtl/*.sv) $(wildcard dv/unit/*/*)
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -f dv/unit/$*/files.f $(shell cat dv/unit/$*/vflags 2>/dev/null) \
	  --top-module tb_$* -Mdir $(@D)/obj -o ../Vtb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

unit: $(BUILD)/unit/$(U)/Vtb
	dv/run_unit.sh $(U) $(BUILD)

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------

$(BUILD)/top/Vtb: dv/tb/files.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*)
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -f dv/tb/files.f $(shell cat dv/tb/vflags 2>/dev/null) \
	  --top-module tb_top -Mdir $(@D)/obj -o ../Vtb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

top: $(BUILD)/top/Vtb

test: $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/Vtb) $(if $(wildcard dv/tb/files.f),top)
	dv/run_tests.sh $(BUILD) $(UNITS)

# -----------------------------------------------------------------------------
# Protocol models (rumur), outside CI
# -----------------------------------------------------------------------------

MODELS := $(basename $(notdir $(wildcard dv/model/*.m)))

$(BUILD)/model/%: dv/model/%.m
	@mkdir -p $(@D)
	rumur --output $@.c $<
	cc -std=c11 -O2 -mcx16 -o $@ $@.c -lpthread

model: $(foreach m,$(MODELS),$(BUILD)/model/$(m))
	@set -e; for m in $(MODELS); do \
	  echo "== $$m"; \
	  timeout 300 $(BUILD)/model/$$m > $(BUILD)/model/$$m.log 2>&1 || { tail -30 $(BUILD)/model/$$m.log; exit 1; }; \
	  grep -E 'states|rules fired|No error found' $(BUILD)/model/$$m.log; \
	  grep -q 'No error found' $(BUILD)/model/$$m.log; \
	done

# -----------------------------------------------------------------------------
# Synthesis and layout with the OpenROAD flow (ASAP7), outside CI
# -----------------------------------------------------------------------------

SYN_TOP ?= mc_top_duplex
ORFS = $(MAKE) -C $(BUILD)/flow/$(SYN_TOP) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
       MC_ROOT=$(CURDIR) MC_TOP=$(SYN_TOP) WORK_HOME=$(CURDIR)/$(BUILD)/flow/$(SYN_TOP) NUM_CORES=$(JOBS)

synth:
	@mkdir -p $(BUILD)/flow/$(SYN_TOP)
	$(ORFS) synth

pnr:
	@mkdir -p $(BUILD)/flow/$(SYN_TOP)
	$(ORFS)

clean:
	rm -rf $(BUILD)
