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

# Floorplan
# The full instance holds about 6 mm2 of cells and 56 SRAM macros (7 mm2) on a
# die of 31 mm2, which leaves room for the macro halos and the channels between
# them. A unit or the decoder is sized from its own area.
ifeq ($(TOP),amb_qec)
export DIE_AREA  = 0 0 5600 5600
export CORE_AREA = 20 20 5580 5580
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
