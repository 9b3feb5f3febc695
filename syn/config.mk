# Levee-TDOA layout settings for one unit

# The unit (UNIT) and the folder of its synthesized netlist (UNIT_NETLIST_DIR)
# come from the make call.
SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = lv_$(UNIT)
export DESIGN_NICKNAME = lv_$(UNIT)

# Netlist and constraints
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST_DIR)/lv_$(UNIT).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)lv_top.sdc

# Slow and fast corners, with the memory macros at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros of the RAM wrapper
MACROS = fakeram7_2048x39 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.62

# Sign-off figures at the end of the flow. The flow drops its own macro
# settings before that step, so the halo is handed on under a name of ours.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff.tcl
export SIGNOFF_MACRO_HALO = $(MACRO_PLACE_HALO)

# Give the correlator room around its 16 delay-line RAMs, which take most of
# its area and leave narrow channels for the lane logic between them. The
# detector's history RAM is 166.6 um tall, so its core must be larger than
# the detector's cells alone would need.
ifneq ($(filter corr detect,$(UNIT)),)
export CORE_UTILIZATION = 35
endif

# Let the ports of the solvers and the register blocks take every track of
# the edge, because their geometry and configuration ports (2,827 and 6,809 in
# Levee-TDOA, 2,887 and 7,222 in Levee-USBL) outnumber the positions left at
# the default spacing of two tracks.
ifneq ($(filter solve regs usbl_dir usbl_regs,$(UNIT)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Widen the register blocks' dies as well, to bring their edges near the
# length that their ports need.
ifneq ($(filter regs usbl_regs,$(UNIT)),)
export CORE_UTILIZATION = 35
endif

# Repair hold with a margin in the correlator and in the Levee-USBL register
# block, because their hold slack into the write data of their RAMs falls
# from the global routes to the extracted wires (by 12 ps or more in the
# correlator and about 30 ps in the register block), past what a repair to
# zero leaves. The layouts that missed without these margins are given in
# Layout results of the README.rst in this folder.
ifeq ($(UNIT),corr)
export HOLD_SLACK_MARGIN = 30
endif
ifeq ($(UNIT),usbl_regs)
export HOLD_SLACK_MARGIN = 60
endif

# Place the DDC's four history RAMs by hand, away from the supply straps.
ifeq ($(UNIT),ddc)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)ddc_macros.tcl
endif

# Place the association queue's RAM by hand for the same reason.
ifeq ($(UNIT),assoc)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)queue_macros.tcl
endif

# Place the blocks laid out before this unit (UNIT_BLOCKS, from UNIT_FLOW_DIR)
# as macros. The CORDIC of the detector's phase build is one, because the
# detector with it holds more than the 40,000 cells laid out whole.
block_files = $(foreach block,$(UNIT_BLOCKS), \
	$(UNIT_FLOW_DIR)/$(block)/results/$(PLATFORM)/lv_$(block)/base/$(subst %,lv_$(block),$(1)))
ifneq ($(UNIT_BLOCKS),)
export PDN_TCL = $(SYN_DIR)pdn_blocks.tcl
export ADDITIONAL_LEFS += $(call block_files,%.lef)
export ADDITIONAL_GDS = $(call block_files,6_final.gds)
export WC_LIB_FILES += $(call block_files,%_WC.lib)
export BC_LIB_FILES += $(call block_files,%_BC.lib)
endif

# Keep a block below M6 with its supply ring on M4 and M5, so that the
# unit around it can cross it with its M6 straps and reach its ring.
ifeq ($(UNIT_AS_BLOCK),1)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif
