# ORFS design configuration of cv_top on ASAP7, shared by make synth (full SRAM) and make pnr (64 KiB SRAM).
export PLATFORM            = asap7
export DESIGN_NAME         = cv_top
export DESIGN_NICKNAME     = covellite_tmr

SRAM_BYTES                ?= 65536
PROJECT_ROOT              := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES       = $(addprefix $(PROJECT_ROOT)/,$(shell grep -v '^[-+/]' $(PROJECT_ROOT)/rtl/cv_top.f))
export VERILOG_DEFINES     = -D CV_ASAP7_MACROS
export VERILOG_TOP_PARAMS  = SRAM_BYTES $(SRAM_BYTES)
export SDC_FILE            = $(PROJECT_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE      :=

# One-port macros: 2048x39 for the full SRAM, 256x256 for the 64 KiB layout build, and the undo
# log's 256x256 and 256x64 and the hold buffer's 64x256 in both
ifeq ($(SRAM_BYTES),1048576)
SRAM_MACRO                 = fakeram7_2048x39
else
SRAM_MACRO                 = fakeram7_256x256
endif
MACROS                     = $(sort $(SRAM_MACRO) fakeram7_256x256 fakeram_256x64 fakeram7_64x256)
export ADDITIONAL_LEFS     = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fakeram.*

export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
export MACRO_PLACE_HALO    = 2 2
export HOLD_SLACK_MARGIN   = 10
export SKIP_LAST_GASP      = 1
