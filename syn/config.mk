export PLATFORM            = asap7
MFL_TOP                   ?= mfl_lsu
export DESIGN_NAME         = $(MFL_TOP)
export DESIGN_NICKNAME     = $(MFL_TOP)_$(MFL_BUILD)

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_FILES       = $(MFL_SOURCES)
export VERILOG_DEFINES     = -DMFL_ASAP7_MACROS $(MFL_DEFINES)
export SDC_FILE            = $(MFL_ROOT)/syn/constraint.sdc

MFL_MACROS                 = fakeregfile_64x64 fakeram7_256x32

# The translation block's L2 ways sit in 256x256 (large) and 128x64 (small)
# macros.
ifeq ($(MFL_TOP),mfl_tlb)
MFL_MACROS                += fakeram7_256x256 fakeram7_128x64
endif

export ADDITIONAL_LEFS     = $(foreach macro,$(MFL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(MFL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE      =
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
