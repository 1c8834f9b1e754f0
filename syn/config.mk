# OpenROAD flow settings for axl_l2c on ASAP7 (stock flow scripts):
#   make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=<repository>/syn/config.mk AXL_PRESET=<preset>
# AXL_PRESET selects the shipped configuration (the top-level Preset parameter): gateway for
# the synthesis and timing check (make synth), controller for layout (make pnr). Not run by
# the CI targets.
AXL_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
AXL_PRESET ?= controller
# AXL_TOP selects a unit instead of the top level (unit by unit, with the unit constraints
# syn/axl_unit.sdc). The unit gets the preset's configuration through its Cfg parameter (the
# package constant AXL_CFG_<PRESET>); index parameters (port, bank, manager port) keep their
# default 0, so a unit instantiated once per port or bank is synthesized once.
AXL_TOP    ?= axl_l2c
AXL_CFG    := axl_pkg::AXL_CFG_$(shell echo '$(AXL_PRESET)' | tr a-z A-Z)

export PLATFORM        = asap7
export DESIGN_NAME     = $(AXL_TOP)
export DESIGN_NICKNAME = $(AXL_TOP)_$(AXL_PRESET)

# Design sources: the file list of the design (include and define lines removed)
export VERILOG_FILES        = $(addprefix $(AXL_ROOT)/, \
                                $(shell grep -E '\.sv$$' $(AXL_ROOT)/rtl/axl_l2c.f))
export VERILOG_INCLUDE_DIRS = $(AXL_ROOT)/rtl/common
# AXL_ASAP7 maps RAM wrappers above 4,096 bits onto the platform macros; the macros' behavioural
# models (rtl/common/asap7) are not read: the flow takes the macros from their LEF and Liberty.
export VERILOG_DEFINES      = -D SYNTHESIS -D AXL_ASAP7
ifeq ($(AXL_TOP),axl_l2c)
export VERILOG_TOP_PARAMS   = Preset {"$(AXL_PRESET)"}
export SDC_FILE             = $(AXL_ROOT)/syn/axl_l2c.sdc
else
export VERILOG_TOP_PARAMS   = Cfg $(AXL_CFG)
export SDC_FILE             = $(AXL_ROOT)/syn/axl_unit.sdc
endif

# The bank synthesized on its own keeps its submodules as modules of the netlist, so that the
# cell statistics give cells, flops and macros per submodule (printed by syn/synth_report.py).
# The names are those the slang front end gives an elaborated module: <module>$<instance path>.
# AXL_BANK_KEEP set empty in the environment synthesizes the bank flat.
ifeq ($(AXL_TOP),axl_bank)
AXL_BANK_KEEP ?= axl_bank_init:u_init \
                 axl_bank_front:u_front \
                 axl_bank_s0:u_front.u_s0 \
                 axl_replay_q:u_front.u_s0.u_rq \
                 axl_bank_land:u_front.u_land \
                 axl_bank_mnt:u_front.u_mnt \
                 axl_bank_s2:u_front.u_s2 \
                 axl_bank_hazard:u_front.u_s2.u_hazard \
                 axl_bank_tag_check:u_front.u_s2.u_check \
                 axl_bank_mnt_check:u_front.u_s2.u_mnt_check \
                 axl_bank_excl:u_front.u_s2.u_excl \
                 axl_bank_arrays:u_arrays \
                 axl_bank_miss:u_miss \
                 axl_bank_s3:u_miss.u_s3 \
                 axl_mshr_file:u_miss.u_mshr \
                 axl_evict_buf:u_miss.u_evict \
                 axl_bank_back:u_back \
                 axl_bank_s4:u_back.u_s4 \
                 axl_bank_merge:u_back.u_s4.u_merge \
                 axl_wmb:u_back.u_s4.u_wmb \
                 axl_atomic_unit:u_back.u_s4.u_atomic \
                 axl_bank_rspq:u_back.u_s4.u_rspq \
                 axl_bank_status:u_back.u_status
export SYNTH_KEEP_MODULES = $(foreach k,$(AXL_BANK_KEEP), \
                              $(word 1,$(subst :, ,$(k)))$$axl_bank.$(word 2,$(subst :, ,$(k))))
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Corners: slow (setup) and fast (hold)
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# After the final report: worst setup and hold slack and violating endpoints of each corner
# (REPORTS_DIR/6_corners.rpt, read by syn/pnr_report.py)
export POST_FINAL_REPORT_TCL = $(AXL_ROOT)/syn/pnr_corners.tcl
# Hold repair (the flow's repair_timing after the clock tree and after global routing, hold
# margin 0): in those two steps the library's hold buffers HB1xp67 to HB4xp67, which the
# platform's cells not to use leave out, are allowed, so that the delay before a register
# behind an input port is built from a few hold buffers instead of many x2 buffers, and the
# repair may add buffers up to 100% of the unit's cells instead of the default 20%.
export PRE_CTS_TCL          = $(AXL_ROOT)/syn/pnr_hold_cells.tcl
export PRE_GLOBAL_ROUTE_TCL = $(AXL_ROOT)/syn/pnr_pre_grt.tcl

# Global routing of the request crossbar: of Controller's 3,097 pins the pin placer puts 1,317
# on the bottom edge and 1,200 on the right one, next to the cells they reach, a pin on every
# track there; with the platform's 25% of each layer's tracks held back the global router
# left 10 tracks of overflow (one track in each of ten routing cells, 7 of them on M6) along
# the right edge, where the port's write line data comes in and the bank's write data goes out,
# and stopped. It suggested 12% instead; the detailed router still checks every spacing.
ifeq ($(AXL_TOP),axl_req_xbar)
export AXL_GRT_LAYER_ADJUSTMENT = 0.12
endif

# RAM macros the technology wrappers may choose
AXL_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 \
             fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(AXL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(AXL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2
# RAM macros kept AXL_MACRO_EDGE_MARGIN um inside the core (syn/pnr_macro_fence.tcl, before
# the flow's macro placement). The bank's arrays of Controller (27 macros, 2,582 pins on a die
# of 159 um) had their macros placed along the bottom edge with 4.8 um between two of them;
# the output buffers of the read code pins placed in that gap, inside the halos, could not be
# legalized (detailed placement failed on 11 of them).
export PRE_MACRO_PLACE_TCL = $(AXL_ROOT)/syn/pnr_macro_fence.tcl
ifeq ($(AXL_TOP),axl_bank_arrays)
export AXL_MACRO_EDGE_MARGIN = 5
endif
# Pin placement: one track between pins instead of the flow's two. A unit laid out on its own
# has every link of the unit as a pin (the response crossbar of Controller has 1,120), and the
# die that 40% utilization gives a small unit has too few pin positions at two tracks.
# The register block keeps the flow's two tracks: at one track its link pins next to the clock
# pin on M5 left router spacing violations, and its die has room for two.
ifeq ($(AXL_TOP),axl_regs)
export PLACE_PINS_ARGS  = -min_distance 2 -min_distance_in_tracks
else
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif
# At one track the clock pin is placed first, with no other pin within AXL_CLK_PIN_KEEPOUT
# tracks of it (syn/pnr_pins.tcl, before the flow's pin placement). The response crossbar of
# Controller (1,120 pins on a die of 18.4 um, 1,412 pin positions at one track, 706 at two)
# and the request crossbar (3,097 pins) kept a metal spacing violation on M5 between the clock
# pin and each pin on the tracks beside it through the detailed router's iterations: the clock
# tree's non-default rule gives the clock net twice the minimum spacing, more than one track
# between pins leaves. With two free tracks on each side of the clock pin the response
# crossbar routes with none; every other pin keeps one track.
export PRE_IO_PLACEMENT_TCL = $(AXL_ROOT)/syn/pnr_pins.tcl
ifneq ($(AXL_TOP),axl_regs)
export AXL_CLK_PIN_KEEPOUT = 2
endif
