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
              --x-assign unique --x-initial unique -j $(JOBS) -O2 $(SIM_EXTRA)

# Code that runs once (constructors, coverage point tables, initial values)
# is compiled without optimization, because gcc spends much of a build on it
SIM_FLAGS  += -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# Every generated file is compiled on its own. Verilator otherwise joins them
# into as many files as build jobs, so with two jobs the coverage build of
# the credgen unit test was two gcc calls on 26 MB of C++ each.
SIM_FLAGS  += --output-groups 0

# Split long functions in every build. The coverage point table of tb_top is
# one function of about 39,000 calls otherwise, and gcc takes over 40 minutes
# on it, and without coverage single files of tb_top need 8 GB each in gcc.
COV_FLAGS  := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage.vlt)
SIM_FLAGS  += $(COV_FLAGS) --output-split-cfuncs 2000

# Unit tests whose runs take a few seconds are compiled without optimization.
# Their builds are large for the time they run, and the mutants rebuild them.
UNIT_O0    := csr lane mem replay rxchk txbuf txcred

# The build B testbench compiles the file of its initial processes without
# optimization (dv/initial.mk). It took 37 s of CPU time instead of 389 s,
# and the runs took 4% to 12% more user time.
INITIAL_O0 := -MAKEFLAGS -f -MAKEFLAGS $(CURDIR)/dv/initial.mk

# Command placed in front of the top testbench builds, such as a lock that
# keeps two of them from sharing a machine with little memory
TOP_WRAP   ?=

# CPU seconds (user and system) of a command and its children, written to
# the file that its standard error goes to
CPU_TIME   := TIMEFORMAT='%3U %3S'; time

TOP_F      := rtl/mc_top_duplex.f
TOP        := mc_top_duplex
SHIP_TOPS  := mc_top_duplex mc_top_tx mc_top_rx

.PHONY: all lint test test_builds FORCE elab coverage coverage_report cputime mutants formal model unit top top_b synth pnr gatex clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped top and its reduced size
# -----------------------------------------------------------------------------

LINT_TOPS  := $(SHIP_TOPS) $(SHIP_TOPS:%=%_reduced)
lint_src    = -f rtl/$(1:_reduced=).f $(if $(filter %_reduced,$(1)),syn/reduced/$(1).sv)

# The tops are checked in parallel and their output printed in order
lint:
	@mkdir -p $(BUILD)/lint
	@$(foreach t,$(LINT_TOPS), \
	  { { $(CPU_TIME) { $(VERILATOR) --lint-only -Wall $(call lint_src,$(t)) --top-module $(t) \
	      > $(BUILD)/lint/$(t).log 2>&1 && \
	    slang -q $(call lint_src,$(t)) --top $(t) >> $(BUILD)/lint/$(t).log 2>&1; }; } 2> $(BUILD)/lint/$(t).cpu; \
	    echo $$? > $(BUILD)/lint/$(t).rc; } & ) wait
	@status=0; for t in $(LINT_TOPS); do \
	  echo "== lint $$t"; cat $(BUILD)/lint/$$t.log; \
	  [ "$$(cat $(BUILD)/lint/$$t.rc)" = 0 ] || status=1; \
	done; exit $$status
	python3 dv/mutants/mutate.py check

# -----------------------------------------------------------------------------
# Elab: Yosys finds no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	@{ $(CPU_TIME) yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl 2>&3; } 3>&2 2> $(BUILD)/elab/elab.cpu

# -----------------------------------------------------------------------------
# Unit tests: dv/unit/<u>/files.f names the sources, top module tb_<u>
# -----------------------------------------------------------------------------

$(BUILD)/unit/%/Vtb: dv/unit/%/files.f $(wildcard rtl/*.sv) $(wildcard rtl/*.f) $(wildcard dv/unit/*/*) $(wildcard dv/formal/*.sv)
	@mkdir -p $(@D)
	{ $(CPU_TIME) $(VERILATOR) $(SIM_FLAGS) $(if $(filter $*,$(UNIT_O0)),-MAKEFLAGS OPT_FAST=-O0) \
	  -f dv/unit/$*/files.f $(shell cat dv/unit/$*/vflags 2>/dev/null) \
	  --top-module tb_$* -Mdir $(@D)/obj -o ../Vtb > $(@D)/build.log 2>&1; } 2> $(@D)/build.cpu || (tail -40 $(@D)/build.log; exit 1)
	@touch $(@D)/ready

unit: $(BUILD)/unit/$(U)/Vtb
	UNIT_ONLY=1 dv/run_tests.sh $(BUILD) $(U)

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------

$(BUILD)/top/Vtb: dv/tb/files.f $(wildcard rtl/*.sv) $(wildcard rtl/*.f) $(wildcard dv/tb/*)
	@mkdir -p $(@D)
	{ $(CPU_TIME) $(TOP_WRAP) $(VERILATOR) $(SIM_FLAGS) -f dv/tb/files.f $(shell cat dv/tb/vflags 2>/dev/null) \
	  --top-module tb_top -Mdir $(@D)/obj -o ../Vtb > $(@D)/build.log 2>&1; } 2> $(@D)/build.cpu || (tail -40 $(@D)/build.log; exit 1)
	@touch $(@D)/ready

top: $(BUILD)/top/Vtb

$(BUILD)/top_b/Vtb: dv/tb_b/files.f $(wildcard rtl/*.sv) $(wildcard rtl/*.f) $(wildcard dv/tb/*) $(wildcard dv/tb_b/*)
	@mkdir -p $(@D)
	{ $(CPU_TIME) $(TOP_WRAP) $(VERILATOR) $(SIM_FLAGS) $(INITIAL_O0) -f dv/tb_b/files.f $(shell cat dv/tb_b/vflags 2>/dev/null) \
	  --top-module tb_top_b -Mdir $(@D)/obj -o ../Vtb > $(@D)/build.log 2>&1; } 2> $(@D)/build.cpu || (tail -40 $(@D)/build.log; exit 1)
	@touch $(@D)/ready

top_b: $(BUILD)/top_b/Vtb

# -----------------------------------------------------------------------------
# Regression: every run starts as soon as its own testbench is built
# -----------------------------------------------------------------------------

# The longest compiles start first
FIRST_UNITS := credgen rxbuf
TEST_EXES   := $(if $(wildcard dv/tb/files.f),$(BUILD)/top/Vtb) \
               $(if $(wildcard dv/tb_b/files.f),$(BUILD)/top_b/Vtb) \
               $(foreach u,$(filter $(UNITS),$(FIRST_UNITS)) $(filter-out $(FIRST_UNITS),$(UNITS)),$(BUILD)/unit/$(u)/Vtb)

# A ready file tells the runner that the testbench of this make call is
# built. An executable left by an earlier call must not run before make has
# checked it. A build writes its own ready file, because make reaches the
# rule below only after it has started every other build.
$(TEST_EXES:Vtb=ready): %/ready: %/Vtb FORCE
	@touch $@

test_builds: $(TEST_EXES:Vtb=ready)

CORES       := $(shell nproc)

# The builds keep going past a failure, and the runner fails every run whose
# testbench was not built once they end. Verilator leaves out its own -j
# under the jobserver of make, so the builds get one job per core here.
test:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/builds.done $(TEST_EXES:Vtb=ready)
	@BUILDS_DONE=$(BUILD)/builds.done dv/run_tests.sh $(BUILD) $(UNITS) & runner=$$!; \
	  $(MAKE) -k -j$(CORES) BUILD=$(BUILD) test_builds; built=$$?; \
	  touch $(BUILD)/builds.done; \
	  wait $$runner; ran=$$?; \
	  [ $$built = 0 ] && [ $$ran = 0 ]

FORCE:

# -----------------------------------------------------------------------------
# Coverage: the test suite built with line and user coverage, rtl/ summed
# -----------------------------------------------------------------------------

COV_EXCLUDE := dv/coverage_exclude.txt
COV_PLAN    := dv/tb/tb_cover.sv dv/tb_b/tb_b_cover.sv

# The coverage builds fill a ccache in the build folder. The mutant builds
# use the same flags, so each finds there every file that its changed line
# does not touch.
CCACHE_LAX   := pch_defines,time_macros,include_file_mtime,include_file_ctime
CCACHE_ENV   := $(if $(shell command -v ccache),OBJCACHE=ccache CCACHE_DIR=$(abspath $(BUILD))/ccache \
                CCACHE_NOHASHDIR=1 CCACHE_SLOPPINESS=$(CCACHE_LAX))

# Report even when a test failed, then return the failure of either step
coverage:
	@$(CCACHE_ENV) $(MAKE) BUILD=$(BUILD)/cov COVERAGE=1 test; status=$$?; \
	  $(MAKE) BUILD=$(BUILD)/cov coverage_report || status=1; \
	  exit $$status

coverage_report:
	python3 dv/coverage.py --runs $(BUILD)/regress.list --exclude $(COV_EXCLUDE) \
	  $(addprefix --plan ,$(COV_PLAN)) $(BUILD)/coverage.txt

# CPU seconds of each step that ran in the build folder
cputime:
	python3 dv/cpu_time.py $(BUILD) --all

# -----------------------------------------------------------------------------
# Mutants: one-line RTL faults of dv/mutants/mutants.tsv against unit tests
# -----------------------------------------------------------------------------

# Two mutants at least run at once, because one mutant alone leaves a core
# idle while it is verilated and while its seeds run. The mutant builds are
# kept out of the jobserver of a parallel make, whose slots they would wait on.
MUTANT_JOBS := $(shell echo $$(( $(JOBS) > 3 ? $(JOBS) / 2 : 2 )))

mutants:
	MAKEFLAGS= dv/mutants/run.sh $(BUILD) $(MUTANT_JOBS)

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs at reduced size, dv/formal/*.sby
# -----------------------------------------------------------------------------

PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

formal:
	@mkdir -p $(BUILD)/formal
	@for p in $(PROOFS); do \
	  ( { $(CPU_TIME) sby -f -d $(BUILD)/formal/$$p dv/formal/$$p.sby > $(BUILD)/formal/$$p.log 2>&1; } \
	      2> $(BUILD)/formal/$$p.cpu; \
	    echo $$? > $(BUILD)/formal/$$p.rc ) & \
	done; wait
	@status=0; for p in $(PROOFS); do \
	  if [ "$$(cat $(BUILD)/formal/$$p.rc)" = 0 ] && grep -q 'DONE (PASS' $(BUILD)/formal/$$p.log; then \
	    echo "PASS formal $$p: $$(grep -oE 'DONE \(PASS[^)]*\)' $(BUILD)/formal/$$p.log | tail -1)"; \
	  else \
	    echo "FAIL formal $$p"; tail -5 $(BUILD)/formal/$$p.log; status=1; \
	  fi; \
	done; exit $$status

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

SYN_TOP   ?= mc_top_duplex
SYN_UNIT  ?=
SYN_CORES ?= 4
SYN_WORK   = $(BUILD)/flow/$(SYN_TOP)
SYN_F      = $(if $(or $(SYN_UNIT),$(SYN_WRAPPER)),$(abspath $(SYN_WORK))/files.f,$(CURDIR)/$(or $(wildcard rtl/$(SYN_TOP).f),$(TOP_F)))
ORFS = $(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
       MC_ROOT=$(CURDIR) MC_TOP=$(SYN_TOP) MC_FILES=$(SYN_F) \
       WORK_HOME=$(abspath $(SYN_WORK)) NUM_CORES=$(SYN_CORES)

# A unit not yet in the top file list is read from its own test list, less
# the testbench files (SYN_UNIT=<name of dv/unit folder>). A wrapper in
# syn/reduced sets the reduced configuration and is added to the list of its
# unit (SYN_TOP=mc_txcred_reduced SYN_UNIT=txcred) or of the top it wraps
# (SYN_TOP=mc_top_duplex_reduced reads rtl/mc_top_duplex.f).
SYN_WRAPPER = $(wildcard syn/reduced/$(SYN_TOP).sv)
SYN_BASE_F  = rtl/$(SYN_TOP:_reduced=).f

syn-files:
	@mkdir -p $(SYN_WORK)
	$(if $(SYN_UNIT),grep -v -e '^dv/' -e '^ *$$' dv/unit/$(SYN_UNIT)/files.f > $(SYN_WORK)/files.f)
	$(if $(SYN_UNIT),,$(if $(SYN_WRAPPER),grep -v '^ *$$' $(SYN_BASE_F) > $(SYN_WORK)/files.f))
	$(if $(SYN_WRAPPER),echo $(SYN_WRAPPER) >> $(SYN_WORK)/files.f)

synth: syn-files
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_4_timing

# The signoff step is piped through tee, so its report is removed first to
# avoid reading a stale one after a failure
pnr: syn-files
	$(ORFS)
	rm -f $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base/6_signoff.rpt
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=6_signoff
	python3 syn/pnr_report.py $(SYN_WORK) $(SYN_TOP)

# -----------------------------------------------------------------------------
# Gate-level reset from X (Icarus), outside CI
# -----------------------------------------------------------------------------

GATE_NETLIST ?= $(SYN_WORK)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v
GATE_WORK     = $(BUILD)/gate/$(SYN_TOP)
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v)
GATE_MEM_KB  ?= 8000000

# The memory limit stops a whole-top run before it crowds out other jobs
gatex:
	@test -f "$(GATE_NETLIST)" || { echo "FAIL gatex $(SYN_TOP): no netlist $(GATE_NETLIST)"; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "FAIL gatex $(SYN_TOP): no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_WORK)
	python3 dv/gate/gate_tb.py --top $(SYN_TOP) --netlist $(GATE_NETLIST) --out $(GATE_WORK)/tb_gate.v
	ulimit -v $(GATE_MEM_KB); /usr/bin/time -v -o $(GATE_WORK)/compile.time \
	  iverilog -g2012 -o $(GATE_WORK)/tb_gate.vvp -s tb_gate $(GATE_WORK)/tb_gate.v \
	  $(GATE_NETLIST) $(GATE_CELLS) $(wildcard dv/macros/*.sv) > $(GATE_WORK)/compile.log 2>&1 \
	  || { tail -20 $(GATE_WORK)/compile.log; exit 1; }
	ulimit -v $(GATE_MEM_KB); /usr/bin/time -v -o $(GATE_WORK)/run.time \
	  vvp -n $(GATE_WORK)/tb_gate.vvp > $(GATE_WORK)/run.log 2>&1; \
	  grep -E '^(X|data|PASS|FAIL) ' $(GATE_WORK)/run.log; \
	  grep -E 'Maximum resident|Elapsed' $(GATE_WORK)/compile.time $(GATE_WORK)/run.time; \
	  grep -q '^PASS gatex ' $(GATE_WORK)/run.log

# -----------------------------------------------------------------------------
# Gate-level top test at the reduced size (Verilator), outside CI
# -----------------------------------------------------------------------------

# Two netlists of mc_top_duplex_reduced run the top testbench on channels
# below 16, or with GSIM_BUILD=b the netlists of mc_top_tx_reduced and
# mc_top_rx_reduced run the build B testbench. GSIM_NET names the tops taken
# as netlists, and the other top of the build is built from RTL. GSIM_RTL=1
# builds the bench on RTL alone. GSIM_NETLIST_<top> replaces the netlist that
# make synth wrote for that top.
.PHONY: gatecells gatertl gatesim

GSIM_BUILD    ?= a
GSIM_TOPS      = $(if $(filter b,$(GSIM_BUILD)),mc_top_tx_reduced mc_top_rx_reduced,mc_top_duplex_reduced)
GSIM_RTL      ?=
GSIM_NET      ?= $(if $(GSIM_RTL),,$(GSIM_TOPS))
GSIM_RTL_TOPS  = $(filter-out $(GSIM_NET),$(GSIM_TOPS))
GSIM_MODE      = $(if $(GSIM_NET),$(if $(GSIM_RTL_TOPS),$(GSIM_NET:mc_top_%_reduced=%)_netlist,netlist),rtl)
GSIM_WORK      = $(BUILD)/gatesim/$(GSIM_BUILD)_$(GSIM_MODE)
GSIM_LIB_DIR   = $(BUILD)/gatesim/lib
GSIM_LIBS      = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
GSIM_TESTS    ?= crc_first latency_idle
GSIM_SEEDS    ?= 1
gsim_netlist   = $(or $(GSIM_NETLIST_$(1)),$(BUILD)/flow/$(1)/results/asap7/$(1)/base/1_2_yosys.v)

# Testbench of each build
ifeq ($(GSIM_BUILD),b)
GSIM_RTL_F     = rtl/mc_build_b.f
GSIM_TB        = tb_top_b
GSIM_TB_F      = dv/gate/tb_top_b_reduced.f
GSIM_TB_SRC    = $(wildcard dv/tb/*) $(wildcard dv/tb_b/*)
GSIM_VFLAGS    = dv/tb_b/vflags
else
GSIM_RTL_F     = rtl/mc_top_duplex.f
GSIM_TB        = tb_top
GSIM_TB_F      = dv/gate/tb_top_reduced.f
GSIM_TB_SRC    = $(wildcard dv/tb/*)
GSIM_VFLAGS    = dv/tb/vflags
endif

GSIM_DESIGN    = $(if $(GSIM_RTL_TOPS),-f $(GSIM_RTL_F) $(GSIM_RTL_TOPS:%=syn/reduced/%.sv),rtl/mc_pkg.sv) \
                 $(foreach t,$(GSIM_NET),$(GSIM_LIB_DIR)/$(t)/$(t).sv $(abspath $(GSIM_LIB_DIR)/$(t)/lib$(t).a))

# The netlist build is compiled without optimization to shorten the gcc run.
# The tests take a few thousand cycles, so run time matters less. Long
# functions are split in every testbench build, because gcc took more than
# 8 GB on one combinational function of the reduced RTL with full-size
# buffers.
GSIM_O0        = -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
GSIM_OPT       = $(if $(GSIM_NET),$(GSIM_O0)) --output-split-cfuncs 2000

# Verilator copies a module into each of its instances, so two netlists in
# one build need twice the memory of one. Each netlist is verilated once into
# a library instead, in a run of its own ahead of the testbench. The
# hierarchical mode of Verilator does the same, but its makefile verilates the
# block twice at once when given two build jobs. Each cell is written out as
# its model, which saves inlining 630,000 cell instances, and long functions
# are split to bound the memory of each gcc call.
GSIM_LIB_FLAGS = $(filter-out --binary --timing,$(SIM_FLAGS)) $(GSIM_O0) -fno-dfg \
                 --output-split 20000 --output-split-cfuncs 2000 --timescale 1ps/1ps

define gsim_library
$$(GSIM_LIB_DIR)/$(1)/lib$(1).a: $$(wildcard $$(call gsim_netlist,$(1))) $$(wildcard dv/gate/*.py) $$(wildcard dv/macros/*.sv)
	@mkdir -p $$(@D)
	@test -f "$$(call gsim_netlist,$(1))" || { echo "FAIL gatesim: no netlist $$(call gsim_netlist,$(1))"; exit 1; }
	@test -n "$$(GSIM_LIBS)" || { echo "FAIL gatesim: no ASAP7 Liberty files under FLOW_HOME"; exit 1; }
	python3 dv/gate/cell_models.py --netlist $$(call gsim_netlist,$(1)) --out $$(@D)/cells.v $$(GSIM_LIBS)
	$$(MAKE) --no-print-directory gatecells GSIM_WORK=$$(@D)
	python3 dv/gate/netlist_rtl.py --netlist $$(call gsim_netlist,$(1)) --out $$(@D)/netlist.v $$(GSIM_LIBS)
	$$(TOP_WRAP) /usr/bin/time -v -o $$(@D)/build.time $$(VERILATOR) $$(GSIM_LIB_FLAGS) --cc --build \
	  --lib-create $(1) rtl/mc_pkg.sv $$(@D)/netlist.v $$(wildcard dv/macros/*.sv) \
	  --top-module $(1) -Mdir $$(@D) > $$(@D)/build.log 2>&1 || (tail -40 $$(@D)/build.log; exit 1)
endef

$(foreach t,mc_top_duplex_reduced mc_top_tx_reduced mc_top_rx_reduced,$(eval $(call gsim_library,$(t))))

# The reduced tops and the library wrappers carry no timescale
$(GSIM_WORK)/Vtb: $(if $(GSIM_RTL_TOPS),$(wildcard rtl/*.sv) $(GSIM_RTL_TOPS:%=syn/reduced/%.sv)) \
                  $(foreach t,$(GSIM_NET),$(GSIM_LIB_DIR)/$(t)/lib$(t).a) $(GSIM_TB_SRC) $(wildcard dv/gate/*)
	@mkdir -p $(@D)
	$(TOP_WRAP) /usr/bin/time -v -o $(@D)/build.time $(VERILATOR) $(SIM_FLAGS) $(GSIM_OPT) --timescale 1ps/1ps \
	  $(GSIM_DESIGN) -f $(GSIM_TB_F) $(shell cat $(GSIM_VFLAGS)) \
	  --top-module $(GSIM_TB) -Mdir $(@D)/obj -o ../Vtb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# The generated models are compared with the PDK models in Icarus, every
# input combination of a gate and random clocked sequences of a flip-flop
gatecells:
	python3 dv/gate/cell_check.py --models $(GSIM_WORK)/cells.v --out-dir $(GSIM_WORK)
	iverilog -g2012 -o $(GSIM_WORK)/tb_cells.vvp -s tb_cells $(GSIM_WORK)/tb_cells.v \
	  $(GSIM_WORK)/cells_gen.v $(GATE_CELLS) > $(GSIM_WORK)/cells.log 2>&1 || { tail -20 $(GSIM_WORK)/cells.log; exit 1; }
	vvp -n $(GSIM_WORK)/tb_cells.vvp > $(GSIM_WORK)/cells_run.log 2>&1; \
	  grep -E '^(MISMATCH|PASS|FAIL) ' $(GSIM_WORK)/cells_run.log; \
	  grep -q '^PASS gatecells ' $(GSIM_WORK)/cells_run.log

# The cells written out by netlist_rtl.py are compared in Verilator with the
# same netlist on the generated cell models, both from zero, on a unit
# netlist without RAM macros (make gatertl SYN_TOP=mc_pack_framer), because
# the macro models scramble read data with $urandom
GRTL_WORK = $(BUILD)/gatertl/$(SYN_TOP)

gatertl:
	@test -f "$(GATE_NETLIST)" || { echo "FAIL gatertl $(SYN_TOP): no netlist $(GATE_NETLIST)"; exit 1; }
	@test -n "$(GSIM_LIBS)" || { echo "FAIL gatertl: no ASAP7 Liberty files under FLOW_HOME"; exit 1; }
	@mkdir -p $(GRTL_WORK)
	python3 dv/gate/cell_models.py --netlist $(GATE_NETLIST) --out $(GRTL_WORK)/cells.v $(GSIM_LIBS)
	$(MAKE) --no-print-directory gatecells GSIM_WORK=$(GRTL_WORK)
	python3 dv/gate/netlist_rtl.py --netlist $(GATE_NETLIST) --prefix rtl_ --out $(GRTL_WORK)/netlist_rtl.v $(GSIM_LIBS)
	python3 dv/gate/rtl_check.py --netlist $(GATE_NETLIST) --top $(SYN_TOP) --prefix rtl_ --out $(GRTL_WORK)/tb_rtl.sv
	/usr/bin/time -v -o $(GRTL_WORK)/build.time $(VERILATOR) $(SIM_FLAGS) $(GSIM_OPT) --timescale 1ps/1ps \
	  $(GRTL_WORK)/cells.v $(GATE_NETLIST) $(GRTL_WORK)/netlist_rtl.v $(GRTL_WORK)/tb_rtl.sv \
	  --top-module tb_rtl -Mdir $(GRTL_WORK)/obj -o ../Vtb_rtl > $(GRTL_WORK)/build.log 2>&1 \
	  || { tail -20 $(GRTL_WORK)/build.log; exit 1; }
	$(GRTL_WORK)/Vtb_rtl +verilator+rand+reset+0 > $(GRTL_WORK)/run.log 2>&1; \
	  grep -E '^(MISMATCH|PASS|FAIL) ' $(GRTL_WORK)/run.log; \
	  grep -q '^PASS gatertl ' $(GRTL_WORK)/run.log

gatesim: $(GSIM_WORK)/Vtb
	@status=0; for test in $(GSIM_TESTS); do for seed in $(GSIM_SEEDS); do \
	  log=$(GSIM_WORK)/$$test.s$$seed.log; \
	  /usr/bin/time -v -o $$log.time $(GSIM_WORK)/Vtb +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +seed=$$seed +TEST=$$test > $$log 2>&1; rc=$$?; \
	  if [ $$rc = 0 ] && grep -q '^TEST PASSED' $$log; then \
	    echo "PASS gatesim $$test seed $$seed: $$(grep '^TEST PASSED' $$log)"; \
	  else \
	    echo "FAIL gatesim $$test seed $$seed (log $$log)"; tail -5 $$log; status=1; \
	  fi; \
	  grep -E 'Maximum resident|Elapsed' $$log.time; \
	done; done; exit $$status

clean:
	rm -rf $(BUILD)
