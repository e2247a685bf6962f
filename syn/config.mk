# Ambert-QEC layout settings

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
TOP     ?= amb_qec

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = $(TOP)
export DESIGN_NICKNAME = $(TOP)
export SDC_FILE        = $(SYN_DIR)amb_qec.sdc
export ABC_CLOCK_PERIOD_IN_PS = 12500

# Corners
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# SRAM macros of the netlist, or of the RTL before synthesis
SRAM_KIT    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_SOURCE = $(if $(wildcard $(SYNTH_NETLIST_FILES)),$(SYNTH_NETLIST_FILES),$(wildcard $(SYN_DIR)../rtl/*.sv))
SRAM_MACROS := $(sort $(shell grep -ohE 'RM_IHPSG13_[0-9A-Za-z_]+' $(SRAM_SOURCE) /dev/null))

export ADDITIONAL_LEFS      += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/gds/$(macro).gds)

# Power stripes of the core grid, shared by pdn.tcl and the decoder placement
export POWER_STRIPE_PITCH  = 75.6
export POWER_STRIPE_OFFSET = 13.6

# Decoders as hard macros, each from the abstract and timing models of its own run
# MACRO_BLOCKS names the cells and MACRO_BLOCK_RESULTS the results folder of
# each run, in the same order. MACRO_BLOCK_LEFS can name copies of the
# abstracts that block_abstract.py made for the instance.
MACRO_BLOCK_FILES = $(join $(addsuffix /,$(MACRO_BLOCK_RESULTS)),$(MACRO_BLOCKS))
MACRO_BLOCK_LEFS ?= $(addsuffix .lef,$(MACRO_BLOCK_FILES))
ifneq ($(strip $(MACRO_BLOCKS)),)
ifneq ($(words $(MACRO_BLOCKS)),$(words $(MACRO_BLOCK_RESULTS)))
$(error MACRO_BLOCKS and MACRO_BLOCK_RESULTS differ in length)
endif
MACRO_BLOCK_MISSING = $(filter-out $(wildcard $(MACRO_BLOCK_LEFS)),$(MACRO_BLOCK_LEFS))
ifneq ($(MACRO_BLOCK_MISSING),)
$(error abstract missing: $(MACRO_BLOCK_MISSING))
endif
export MACRO_BLOCKS
export ADDITIONAL_LEFS      += $(MACRO_BLOCK_LEFS)
export ADDITIONAL_SLOW_LIBS += $(addsuffix _slow.lib,$(MACRO_BLOCK_FILES))
export ADDITIONAL_FAST_LIBS += $(addsuffix _fast.lib,$(MACRO_BLOCK_FILES))
export ADDITIONAL_GDS       += $(addsuffix /6_final.gds,$(MACRO_BLOCK_RESULTS))
endif

# Floorplan
# A unit or the decoder is sized from its own area. The flat instance holds
# about 6 mm2 of cells and 56 SRAM macros (7 mm2) on a die of 31 mm2, which
# leaves room for the macro halos and the channels between them.
#
# With the decoders as macros, the die is sized from their abstracts. The two
# decoders sit side by side along the bottom, with a channel of
# MACRO_BLOCK_CHANNEL around them and MACRO_BLOCK_GAP between them for the
# power grid and the clock and reset routes. All of their pins are on the top
# edge, so the front end, with its 16 SRAM macros, fills a strip of
# FRONT_END_HEIGHT above them. Its cells need about 2.2 mm2 and its
# macros 1.7 mm2, so at a width of two decoders a strip of 1 mm leaves them at
# under half density.
export MACRO_BLOCK_CHANNEL = 100
export MACRO_BLOCK_GAP     = 200
export MACRO_ROW_SPACING   = 80
FRONT_END_HEIGHT           = 1000
DIE_MARGIN                 = 40
ifeq ($(TOP),amb_qec)
ifneq ($(strip $(MACRO_BLOCKS)),)
BLOCK_DIE := $(shell awk -v channel=$(MACRO_BLOCK_CHANNEL) -v gap=$(MACRO_BLOCK_GAP) \
  -v strip=$(FRONT_END_HEIGHT) -v margin=$(DIE_MARGIN) \
  '$$1 == "SIZE" { width += $$2; if ($$4 > height) height = $$4 } \
   END { printf "%d %d", 2 * margin + 2 * channel + width + gap * (blocks - 1) + 0.999, \
         2 * margin + channel + height + strip + 0.999 }' blocks=$(words $(MACRO_BLOCKS)) $(MACRO_BLOCK_LEFS))
export DIE_AREA  = 0 0 $(BLOCK_DIE)
export CORE_AREA = $(DIE_MARGIN) $(DIE_MARGIN) $(shell echo $(BLOCK_DIE) | awk '{print $$1 - $(DIE_MARGIN), $$2 - $(DIE_MARGIN)}')
export MACRO_PLACEMENT_TCL = $(SYN_DIR)place_blocks.tcl
export POST_PDN_TCL        = $(SYN_DIR)pdn_blocks.tcl

# Repair the instance to a margin, and again on its routed wires
# Its paths from the window manager into the decoders' load pins cross a
# millimetre or more of routed wire, which the estimated repairs time short.
export SETUP_SLACK_MARGIN    = 0.2
export POST_DETAIL_ROUTE_TCL = $(SYN_DIR)../tools/repair_routed.tcl

# Keep the ports on the edges of the front-end strip
BLOCK_TOP := $(shell echo $(BLOCK_DIE) | awk '{print $$2 - $(DIE_MARGIN) - $(FRONT_END_HEIGHT)}')
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-$(BLOCK_TOP) -exclude right:0-$(BLOCK_TOP)
else
export DIE_AREA  = 0 0 5600 5600
export CORE_AREA = 20 20 5580 5580
endif
else
export CORE_UTILIZATION = 35
endif
export PLACE_DENSITY    = 0.60

# Size the calibration unit's die for its pins
# Alone it has 5,320 ports (the shadow table in, both expanded tables out). A die
# sized from its cells at 35% holds them only at every track, and the router then
# left 1,061 shorts and spacing faults between neighbouring pins. At 20% the edge
# holds them at every second track. In the instance these are internal nets.
ifeq ($(TOP),amb_calib)
export CORE_UTILIZATION = 20
endif

# Size the graph store's die for the node store's read data
# With the half-period budgets at 35%, the global router found a spot beside the
# pins on the core edge with over twice the tracks that detailed routing can
# fill, and the run stopped there.
ifeq ($(TOP),amb_graph)
export CORE_UTILIZATION = 30
endif

# Place the decoder's SRAM macros by script and its ports on its top edge
# The flow's macro placer found no placement for either decoder within 40
# minutes, so the 20 macros are placed at fixed spots along the bottom and
# side edges of the core instead. The instance meets the decoder's ports
# from the front end above it, so the pin placer keeps them on the top edge.
# Left free, it puts most of them beside the macros, out of the instance's
# reach.
ifneq ($(filter $(TOP),amb_decoder amb_decoder_z),)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)place_decoder.tcl
export PLACE_PINS_ARGS     = -exclude bottom:* -exclude left:* -exclude right:*

# Repair the decoder's setup paths to a margin
# Repair runs on estimated parasitics and stops at zero slack, and detailed
# routing then took up to 0.67 ns from the decoder's paths. The margin asks
# the floorplan, clock tree and global route repairs for that much more.
export SETUP_SLACK_MARGIN  = 0.4

# Repair the routed decoder on extracted wires
export POST_DETAIL_ROUTE_TCL = $(SYN_DIR)../tools/repair_routed.tcl
endif

# Widen the margin between die and core
# The macro placer puts macros against the core edge, and the pins on that edge
# then have only the margin to reach around them. The kit's 17.5 um margin
# left the queue's pins short of routing tracks there.
export CORE_MARGIN      = 40
export MACRO_PLACE_HALO = 20 20
export PDN_TCL          = $(SYN_DIR)pdn.tcl

# Time the reset ports once the resizer has buffered them
export PRE_CTS_TCL = $(SYN_DIR)time_resets.tcl

# Fill with filler cells alone
# The kit's decap cells break rule M1.b of its DRC deck, so they are left out.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL   = 1

# Record the routed figures for the layout check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff_checks.tcl
