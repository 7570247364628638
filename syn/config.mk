# ORFS design configuration of cv_top on ASAP7, shared by make synth (full SRAM) and make pnr (64 KiB SRAM).
export PLATFORM            = asap7
export DESIGN_NAME         = cv_top
export DESIGN_NICKNAME     = covellite_tmr

SRAM_BYTES                ?= 65536
PROJECT_ROOT              := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES      := $(addprefix $(PROJECT_ROOT)/,$(shell grep -v '^[-+/]' $(PROJECT_ROOT)/rtl/cv_top.f))
export VERILOG_DEFINES     = -D CV_ASAP7_MACROS
export VERILOG_TOP_PARAMS  = SRAM_BYTES $(SRAM_BYTES)
export SDC_FILE            = $(PROJECT_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1

# TOP-LEVEL UNITS
# Each entry is instance:module, with the parameters that cv_top passes to the instance. Every unit
# keeps its module in the full synthesis, so its cells can be counted, and make pnr with
# UNIT=<instance> lays it out alone from its own RTL, in a work folder of its own.
UNITS                      = u_reset_ctrl:cv_reset_ctrl \
                             g_ingress[0].u_ingress:cv_lane_ingress:LANE=0 \
                             g_ingress[1].u_ingress:cv_lane_ingress:LANE=1 \
                             g_ingress[2].u_ingress:cv_lane_ingress:LANE=2 \
                             u_voter:cv_voter \
                             u_router:cv_router:SRAM_BYTES=$(SRAM_BYTES) \
                             u_hold_buffer:cv_hold_buffer \
                             u_egress:cv_egress \
                             u_resp_merge:cv_resp_merge \
                             u_replicator:cv_replicator \
                             u_sequencer:cv_sequencer:SRAM_BYTES=$(SRAM_BYTES) \
                             u_sram_ctrl:cv_sram_ctrl:SRAM_BYTES=$(SRAM_BYTES) \
                             u_undo_log:cv_undo_log \
                             u_watchdog:cv_watchdog \
                             u_word_arb:cv_word_arb \
                             u_event_log:cv_event_log:SRAM_BYTES=$(SRAM_BYTES) \
                             u_regfile:cv_regfile:FIX_UNITS=13:SRAM_BYTES=$(SRAM_BYTES)

# PARTS OF LARGE UNITS
# A unit above the 40,000 cells that one layout takes here is laid out by its children, which
# synthesis keeps as modules of their own, and so is a part that is itself too large (the row
# pipeline). The widths are the $bits of the types that the parent passes, because a parameter
# value cannot name a package type here.
SRAM_ROWS                 := $(shell echo $$(($(SRAM_BYTES) / 64 / 8)))
PARTS                      = u_router.u_ctrl:cv_router_ctrl:SRAM_BYTES=$(SRAM_BYTES) \
                             u_router.u_ar_queue:cv_router_queue:WIDTH=77 \
                             u_router.u_aw_queue:cv_router_queue:WIDTH=77 \
                             u_router.u_w_queue:cv_router_queue:WIDTH=154 \
                             u_router.u_ar_table:cv_router_ar_table \
                             u_hold_buffer.u_beats:cv_hold_beats \
                             u_hold_buffer.u_control:cv_hold_control \
                             u_hold_buffer.u_payload:cv_hold_payload \
                             u_sram_ctrl.u_fill:cv_sram_fill:ROWS=$(SRAM_ROWS) \
                             u_sram_ctrl.u_read_pipe:cv_sram_read_pipe:SRAM_BYTES=$(SRAM_BYTES) \
                             u_sram_ctrl.u_write_merge:cv_sram_write_merge:SRAM_BYTES=$(SRAM_BYTES) \
                             u_sram_ctrl.u_word_slot:cv_sram_queue:WIDTH=85:DEPTH=2:CHECKED_W=85 \
                             u_sram_ctrl.u_rec_slot:cv_sram_queue:WIDTH=157:DEPTH=1:CHECKED_W=20 \
                             u_sram_ctrl.u_replay_slot:cv_sram_queue:WIDTH=570:DEPTH=1:CHECKED_W=22 \
                             u_sram_ctrl.u_scrubber:cv_scrubber:ROWS=$(SRAM_ROWS) \
                             u_sram_ctrl.u_row_pipe:cv_sram_row_pipe \
                             u_sram_ctrl.u_row_pipe.u_control:cv_sram_row_control:B_DEPTH=8 \
                             u_sram_ctrl.u_row_pipe.u_fetch:cv_sram_row_fetch \
                             u_sram_ctrl.u_row_pipe.u_merge:cv_sram_row_merge \
                             u_sram_ctrl.u_row_pipe.u_b_queue:cv_sram_queue:WIDTH=10:DEPTH=8:CHECKED_W=10 \
                             u_sram_ctrl.u_arb:cv_sram_arb \
                             u_sram_ctrl.u_bank_mux:cv_sram_bank_mux \
                             u_sram_ctrl.u_report:cv_sram_report:QUEUES=10:UNITS=11 \
                             u_sram_ctrl.g_bank[0].u_bank:cv_sram_bank:ROWS=$(SRAM_ROWS):BANK=0 \
                             u_sram_ctrl.g_bank[1].u_bank:cv_sram_bank:ROWS=$(SRAM_ROWS):BANK=1 \
                             u_sram_ctrl.g_bank[2].u_bank:cv_sram_bank:ROWS=$(SRAM_ROWS):BANK=2 \
                             u_sram_ctrl.g_bank[3].u_bank:cv_sram_bank:ROWS=$(SRAM_ROWS):BANK=3 \
                             u_sram_ctrl.g_bank[4].u_bank:cv_sram_bank:ROWS=$(SRAM_ROWS):BANK=4 \
                             u_sram_ctrl.g_bank[5].u_bank:cv_sram_bank:ROWS=$(SRAM_ROWS):BANK=5 \
                             u_sram_ctrl.g_bank[6].u_bank:cv_sram_bank:ROWS=$(SRAM_ROWS):BANK=6 \
                             u_sram_ctrl.g_bank[7].u_bank:cv_sram_bank:ROWS=$(SRAM_ROWS):BANK=7

PIN_DENSE_PARTS            = u_sram_ctrl.u_row_pipe.u_fetch u_sram_ctrl.u_row_pipe.u_merge u_router.u_ctrl \
                             u_sram_ctrl.u_bank_mux

UNIT                      ?=

ifeq ($(UNIT),)
# The frontend names each module after its instance path
export SYNTH_KEEP_MODULES  = $(foreach unit,$(UNITS) $(PARTS),$(word 2,$(subst :, ,$(unit)))$$cv_top.$(word 1,$(subst :, ,$(unit))))
else
UNIT_ENTRY                := $(filter $(UNIT):%,$(UNITS) $(PARTS))
ifneq ($(words $(UNIT_ENTRY)),1)
$(error UNIT must name one instance of UNITS or PARTS, not "$(UNIT)")
endif
UNIT_PARAMETER            := $(subst =, ,$(wordlist 3,9,$(subst :, ,$(UNIT_ENTRY))))
export DESIGN_NAME         = $(word 2,$(subst :, ,$(UNIT_ENTRY)))
# A split part synthesized alone keeps its own parts, named after their path below it
UNIT_PARTS                 = $(filter $(UNIT).%,$(PARTS))
export SYNTH_KEEP_MODULES  = $(foreach part,$(UNIT_PARTS),$(word 2,$(subst :, ,$(part)))$$$(DESIGN_NAME).$(patsubst $(UNIT).%,%,$(word 1,$(subst :, ,$(part)))))
export VERILOG_TOP_PARAMS  = $(UNIT_PARAMETER)
# Interface ports of a unit become flat ports named after the interface signal
export SYNTH_SLANG_ARGS    = --allow-toplevel-iface-ports
# The row pipeline's fetch and merge parts carry whole rows on their ports. The fetch part has
# 3,745 port bits, more than the 3,268 pin positions of M4 and M5 two tracks apart on the edge of
# its die. Their pins go on M4 to M7, one track apart. So do those of the router's control part,
# whose 3,297 port bits meet only 1,076 positions on the edge of its small die, and those of the
# bank select, whose 6,097 port bits met 2,672 positions.
ifneq ($(filter $(UNIT),$(PIN_DENSE_PARTS)),)
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
endif
endif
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
# Setup repair aims 40 ps past zero and runs its last-gasp pass. Without them, repair after clock
# tree synthesis left the lane ingress 22 ps and the replicator 83 ps short of zero.
export SETUP_SLACK_MARGIN  = 40
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/corners.tcl

# COPY SEPARATION
# The copies of every triplicated register and synchronizer are placed in stripes of their own
# at least this far apart (micrometres), so that one particle strike seldom reaches two copies of
# one bit. make copy_distance measures the layout against the same figure.
export COPY_DISTANCE_UM    = 5
export POST_FLOORPLAN_TCL  = $(PROJECT_ROOT)/syn/copy_regions.tcl

# The smallest units hold triplicated registers in a core a few micrometres wide at the
# utilization above, too narrow for three stripes COPY_DISTANCE_UM apart, and in the units where
# each copy holds over a tenth of the cell area the three stripes take most of the core. Their
# cores are drawn larger, at the utilization given here in percent.
SPARSE_CORES               = u_reset_ctrl:7 u_word_arb:10 u_sram_ctrl.u_fill:5 u_sram_ctrl.u_arb:2 \
                             u_sram_ctrl.u_scrubber:15 u_watchdog:25 \
                             u_sram_ctrl.u_row_pipe.u_control:22 u_hold_buffer.u_payload:25 \
                             u_egress:25 u_hold_buffer.u_control:30 u_regfile:30 u_resp_merge:30 \
                             u_sram_ctrl.u_word_slot:35
ifneq ($(filter $(UNIT):%,$(SPARSE_CORES)),)
export CORE_UTILIZATION    = $(lastword $(subst :, ,$(filter $(UNIT):%,$(SPARSE_CORES))))
endif

# Global placement of the undo log leaves a cell over the middle of one of its 84 um tall macros,
# farther from a free row than the 100 rows that detailed placement searches by default.
ifeq ($(UNIT),u_undo_log)
export DETAIL_PLACEMENT_ARGS = -max_displacement {500 400}
endif
