# =============================================================================
# config.mk : OpenROAD flow configuration, ASAP7, build A
# =============================================================================

export DESIGN_NAME         = $(MC_TOP)
export PLATFORM            = asap7
export DESIGN_NICKNAME     = $(MC_TOP)

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_FILES       = $(shell sed -e 's|^|$(MC_ROOT)/|' $(MC_ROOT)/rtl/mc_top_duplex.f)
export VERILOG_DEFINES     = -DMC_FAKERAM
export SYNTH_SLANG_ARGS    = --ignore-assertions
export SDC_FILE            = $(MC_ROOT)/syn/constraints.sdc

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
export ADDER_MAP_FILE      =
export CORE_UTILIZATION    = 40
