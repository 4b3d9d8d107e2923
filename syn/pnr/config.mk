FLM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
FLM_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# SIZE
# The reduced size lays out flm_top_reduced, which has the ports of flm_top
# and a smaller commit buffer, so the pin placement and the SDC serve both.
# PNR_SIZE=unit lays out one module instance of flm_top on its own, named by
# PNR_UNIT, with the unit SDC. The synchronizers go together in one wrapper.
PNR_SIZE ?= full
ifeq ($(PNR_SIZE),full)
export DESIGN_NAME = flm_top
FLM_TOP_FILES =
export SDC_FILE = $(FLM_ROOT)/syn/flm_top.sdc
else ifeq ($(PNR_SIZE),reduced)
export DESIGN_NAME = flm_top_reduced
FLM_TOP_FILES = syn/pnr/flm_top_reduced.sv
export SDC_FILE = $(FLM_ROOT)/syn/flm_top.sdc
else ifeq ($(PNR_SIZE),unit)
export DESIGN_NAME = flm_$(PNR_UNIT)
FLM_TOP_FILES = syn/pnr/flm_synchronizers.sv
export SDC_FILE = $(FLM_ROOT)/syn/pnr/unit.sdc
else
$(error PNR_SIZE must be full, reduced or unit, not $(PNR_SIZE))
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

# SOURCES
# The file lists are the ones make synth reads, with the RAM wrappers mapped
# to the SRAM macros.
export VERILOG_FILES = $(addprefix $(FLM_ROOT)/,$(shell cat $(FLM_ROOT)/rtl/flm_top.f $(FLM_ROOT)/rtl/flm_macros.f) \
  $(FLM_TOP_FILES))
export VERILOG_DEFINES = -D SYNTHESIS -D FLM_SRAM_MACROS

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The speed script of abc leaves about 40,000 buffers in chains, which the
# floorplan repair does not take out. They are removed before placement, and
# the placement repair buffers the netlist again from real wire lengths.
export REMOVE_ABC_BUFFERS = 1

# SRAM MACROS
# Both sizes instantiate the same macros, because the reduced commit buffer
# still needs the 256-deep two-port macros.
FLM_MACROS = \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_256x8_c3_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_256x16_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach macro,$(FLM_MACROS),$(FLM_SRAM)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(FLM_MACROS),$(FLM_SRAM)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(FLM_MACROS),$(FLM_SRAM)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(FLM_MACROS),$(FLM_SRAM)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach macro,$(FLM_MACROS),$(FLM_SRAM)/gds/$(macro).gds)

export CORNERS = slow fast

# FLOORPLAN
# The outline is set by the edges, not by a utilization. About 3,200 signal
# pins three tracks apart take 4,600 um of edge, which the east and west
# edges and the ends of the north and south edges beside the macro rows of
# macros.tcl give on a die of 2,400 by 2,800 um. The third half's 500 pins
# took the 400 um added to the height. The cells and macros fill about a
# third of the core. The core ring sits in the 20 um margin.
ifneq ($(PNR_SIZE),unit)
export DIE_AREA = 0 0 2400 2800
export CORE_AREA = 20 20 2380 2780
export IO_CONSTRAINTS = $(FLM_ROOT)/syn/pnr/io.tcl
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks
# At a density of 0.50 the cells crowded the south-east quarter up to 60 %
# and left the middle of the core empty.
export PLACE_DENSITY = 0.35
else
# Unit outlines (width and height in um). Most units are set by their pins,
# three tracks apart around the edge with a tenth to spare, and the regs,
# guardians, tap and self-test by their cells at about 40 %. A unit with
# macros is as wide as its macro row, and its pins keep off the edge that
# row stands on.
FLM_DIE_regs = 400 400
FLM_DIE_lockstep_shell = 950 950
FLM_DIE_comparator = 440 440
FLM_DIE_selftest = 200 200
FLM_DIE_fault = 240 240
FLM_DIE_mode_ctrl = 220 220
FLM_DIE_tcm_tap = 280 280
FLM_DIE_undo_log = 1410 520
FLM_DIE_ckpt_ctrl = 400 400
FLM_DIE_slot_store = 830 650
FLM_DIE_rollback = 450 450
FLM_DIE_commit_buf = 1890 1100
FLM_DIE_can_guardians = 370 370
FLM_DIE_synchronizers = 140 140
FLM_DIE = $(FLM_DIE_$(PNR_UNIT))
ifeq ($(FLM_DIE),)
$(error PNR_UNIT must be one of $(patsubst FLM_DIE_%,%,$(filter FLM_DIE_%,$(.VARIABLES))))
endif
FLM_DIE_X = $(word 1,$(FLM_DIE))
FLM_DIE_Y = $(word 2,$(FLM_DIE))
export DIE_AREA = 0 0 $(FLM_DIE_X) $(FLM_DIE_Y)
export CORE_AREA = 20 20 $(shell echo $$(($(FLM_DIE_X) - 20)) $$(($(FLM_DIE_Y) - 20)))
FLM_PIN_EDGES_undo_log = -exclude top:*
FLM_PIN_EDGES_commit_buf = -exclude bottom:*
FLM_PIN_EDGES_slot_store = -exclude top:* -exclude bottom:*
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks $(FLM_PIN_EDGES_$(PNR_UNIT))
export PLACE_DENSITY = 0.55
# The hold repair at the clock tree buffers most port endpoints of a small
# unit, which takes the self-test and the tap from about 40 % to 60-65 %
# after the clock tree. The stock buffer cap is raised for that repair.
export PRE_CTS_TCL = $(FLM_ROOT)/syn/pnr/unit_cts.tcl
endif
export MACRO_PLACEMENT_TCL = $(FLM_ROOT)/syn/pnr/macros.tcl
export PDN_TCL = $(FLM_ROOT)/syn/pnr/pdn.tcl

# PLACEMENT AND TIMING REPAIR
# The TCM read data reaches the core's read data through one gate with 0.5 ns
# of budget, and port buffers on both pins took half of it. The pins of each
# such path sit side by side, so the gate drives its pin directly.
export DONT_BUFFER_PORTS = 1
export HOLD_SLACK_MARGIN = 0.2
export PRE_GLOBAL_ROUTE_TCL = $(FLM_ROOT)/syn/pnr/global_route.tcl
# The stock antenna repair on the global route is replaced by the pass in
# antenna.tcl, which inserts diodes instead of jumpers.
export SKIP_ANTENNA_REPAIR = 1
export POST_GLOBAL_ROUTE_TCL = $(FLM_ROOT)/syn/pnr/antenna.tcl
# The stock antenna loop after the detailed route is replaced by the one in
# route_repair.tcl, which also reports the slack from the extracted wires.
export SKIP_ANTENNA_REPAIR_POST_DRT = 1
export POST_DETAIL_ROUTE_TCL = $(FLM_ROOT)/syn/pnr/route_repair.tcl
# Extra hold margin at the SRAM macro clock pins for the repair at the global
# route (global_route.tcl), in ns
export FLM_MACRO_HOLD_MARGIN ?= 0.25

# The machine is shared, so the flow gets three threads, not all of them.
export NUM_CORES ?= 3

export POST_FINAL_REPORT_TCL = $(FLM_ROOT)/syn/pnr/final_corners.tcl
