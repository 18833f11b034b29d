# =============================================================================
# config.mk : OpenROAD flow configuration, ASAP7, build A
# =============================================================================

# ===========================================================================
# Design
# ===========================================================================

MC_FILES                  ?= $(MC_ROOT)/rtl/mc_top_duplex.f

export DESIGN_NAME         = $(MC_TOP)
export DESIGN_NICKNAME     = $(MC_TOP)
export PLATFORM            = asap7

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_FILES       = $(shell sed -e '/^ *$$/d' -e 's|^|$(MC_ROOT)/|' $(MC_FILES))
export VERILOG_DEFINES     = -DMC_FAKERAM
export SDC_FILE            = $(MC_ROOT)/syn/constraints.sdc

# Some flow releases already pass --ignore-assertions in their preamble, and
# slang rejects the option given twice, so it is added only where missing.
SLANG_IGNORES_ASSERTIONS  := $(shell grep -l -e '--ignore-assertions' $(FLOW_HOME)/scripts/synth_preamble.tcl)
SLANG_ASSERTION_ARGS       = $(if $(SLANG_IGNORES_ASSERTIONS),,--ignore-assertions)

# Per-channel and per-cell tables are written from unrolled loops, which
# Yosys turns into memories with one write port per iteration, and its write
# priority pass then runs for hours. Arrays are kept as flip-flops instead.
export SYNTH_SLANG_ARGS    = $(SLANG_ASSERTION_ARGS) --no-implicit-memories

# ===========================================================================
# Macros
# ===========================================================================

# RAMs through mc_ram_sp, register files through mc_rf_1r1w
MC_MACROS                  = fakeram7_256x256 \
                             fakeram7_64x256 \
                             fakeregfile_128x64 \
                             fakeregfile_64x64 \
                             fakeregfile_32x46

export ADDITIONAL_LEFS     = $(foreach m,$(MC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(MC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# ===========================================================================
# Corners and floorplan
# ===========================================================================

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE      =
export CORE_UTILIZATION    = 40

# Hold repair aims 20 ps past zero, because the repair after clock tree
# synthesis otherwise leaves paths a few picoseconds short once routed
export HOLD_SLACK_MARGIN   = 20

# ===========================================================================
# Per-unit settings
# ===========================================================================

# Detailed routing of mc_lane_tx at the default density was still repairing
# thousands of violations after an hour, so the unit gets a larger core and a
# looser placement to leave the router room.
ifeq ($(MC_TOP),mc_lane_tx)
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.45
endif

# mc_lane_rx carries the same eight-lane reversal and degrade selects as
# mc_lane_tx, so it starts from the settings that routed there. Its 520 PHY
# input bits are registered straight from the ports, and at the fast corner
# the built tree reaches those flops about 270 ps after the port budget's
# launch edge. Hold repair then needs more buffers than the flow's step
# allows, so syn/cts_hold.tcl repairs with a larger limit instead.
ifeq ($(MC_TOP),mc_lane_rx)
export CORE_UTILIZATION       = 30
export PLACE_DENSITY          = 0.45
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(MC_ROOT)/syn/cts_hold.tcl
endif

# The first layout of mc_credgen_reduced stopped in detailed routing, and
# mc_csr_reduced, built the same way from per-channel flip-flop state, left
# 10,403 spacing violations after the first routing pass at 40%. Both are
# placed as loosely as mc_lane_tx.
ifneq ($(filter $(MC_TOP),mc_credgen_reduced mc_csr_reduced),)
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.45
endif

# mc_pack (46,410 cells) is larger than any unit routed so far, and the two
# layouts near its size stopped in detailed routing at 40%. mc_train_send and
# mc_link_phy_tx contain mc_lane_tx. All start from the settings that routed
# mc_lane_tx.
ifneq ($(filter $(MC_TOP),mc_pack mc_train_send mc_link_phy_tx),)
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.45
endif

# The forwarded clock output sb_tx_clk hangs on the sb_clk net. A port buffer
# there is taken by clock tree synthesis for an existing clock buffer, and the
# whole sb_clk tree is skipped, which leaves hold repair on unbalanced flops.
# Only the inputs of this unit are buffered.
ifeq ($(MC_TOP),mc_sbfc_tx)
export BUFFER_PORTS_ARGS   = -inputs
endif
