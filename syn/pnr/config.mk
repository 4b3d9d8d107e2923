FLM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
FLM_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# SIZE
# The reduced size lays out flm_top_reduced, which has the ports of flm_top
# and a smaller commit buffer, so the pin placement and the SDC serve both.
PNR_SIZE ?= full
ifeq ($(PNR_SIZE),full)
export DESIGN_NAME = flm_top
FLM_TOP_FILES =
else ifeq ($(PNR_SIZE),reduced)
export DESIGN_NAME = flm_top_reduced
FLM_TOP_FILES = syn/pnr/flm_top_reduced.sv
else
$(error PNR_SIZE must be full or reduced, not $(PNR_SIZE))
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

# SOURCES
# The file lists are the ones make synth reads, with the RAM wrappers mapped
# to the SRAM macros.
export VERILOG_FILES = $(addprefix $(FLM_ROOT)/,$(shell cat $(FLM_ROOT)/rtl/flm_top.f $(FLM_ROOT)/rtl/flm_macros.f) \
  $(FLM_TOP_FILES))
export VERILOG_DEFINES = -D SYNTHESIS -D FLM_SRAM_MACROS
export SDC_FILE = $(FLM_ROOT)/syn/flm_top.sdc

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
# The utilization is taken from the synthesized area, which still holds the
# buffers of abc, so the placed design fills less of the core than this.
# The core ring sits in the margin, so the core keeps 20 um from the die edge.
# At 70 % the global route overflowed next to the pins of the east edge.
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export MACRO_PLACE_HALO = 25 25
export PDN_TCL = $(FLM_ROOT)/syn/pnr/pdn.tcl
export IO_CONSTRAINTS = $(FLM_ROOT)/syn/pnr/io.tcl
# The block has about 2,600 signal pins. Four tracks between pins spread them
# along the edges instead of packing them where their logic sits.
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks

# PLACEMENT AND TIMING REPAIR
export PLACE_DENSITY = 0.55
export HOLD_SLACK_MARGIN = 0.2
export PRE_GLOBAL_ROUTE_TCL = $(FLM_ROOT)/syn/pnr/global_route.tcl

export NUM_CORES := $(shell nproc)

export POST_FINAL_REPORT_TCL = $(FLM_ROOT)/syn/pnr/final_corners.tcl
