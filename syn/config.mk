# OpenROAD flow configuration, ASAP7. DESIGN_NAME is bmb_tcspc for make synth and the unit
# for make pnr. BMB_RTL may point at another RTL folder.

BMB_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BMB_RTL     ?= $(abspath $(BMB_SYN_DIR)/../rtl)
BMB_UNIT    ?= bmb_tcspc

export PLATFORM        = asap7
export DESIGN_NAME     = $(BMB_UNIT)
export DESIGN_NICKNAME = $(BMB_UNIT)

# Sources in the order of the file list
export VERILOG_FILES = $(addprefix $(BMB_RTL)/,$(shell sed -e 's/#.*//' $(BMB_RTL)/bmb_tcspc.f))
export SDC_FILE      = $(BMB_SYN_DIR)/bmb_tcspc.sdc

export SYNTH_HDL_FRONTEND = slang

# Yosys's synth pass skips ABC, so the netlist is mapped once, by the flow's own ABC run
# against the cell libraries at the clock period
export SYNTH_ARGS = -noabc

# SRAM macros behind bmb_sram_sp. Their Liberty files are in ns, the cell libraries in ps.
BMB_MACROS = fakeram7_2048x39 fakeram7_128x64

export ADDITIONAL_LEFS = $(foreach m,$(BMB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BMB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# make synth SYNTH_BUILD=small synthesizes the whole block at the small build, for the
# gate-level runs
ifeq ($(BMB_SYNTH_BUILD),small)
export VERILOG_TOP_PARAMS = Cfg bmb_pkg::CfgSmall
endif

# Slow corner (SS, 0.63 V, 100 C) for synthesis. The flow builds LIB_FILES from the
# corner's cell libraries followed by ADDITIONAL_LIBS.
export CORNER = WC

# Layout (make pnr)
ifeq ($(BMB_LAYOUT),1)

# Timing and repair at the slow and the fast corner (FF, 0.77 V, 25 C)
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform's adder map brings in HAxp5, which is on the don't-use list, so adders are
# left to ABC
export ADDER_MAP_FILE =

# Units of more than 40,000 cells in make synth are laid out at the small build, and the
# accumulator as one of its banks (bmb_accum_bank, bank 0, with its three macros)
BMB_SMALL_UNITS = bmb_ingress bmb_fine bmb_result bmb_regs
ifneq ($(filter $(BMB_UNIT),$(BMB_SMALL_UNITS)),)
export VERILOG_TOP_PARAMS = Cfg bmb_pkg::CfgSmall
endif

# The bank's three macros are 170 um tall, so its core is taller than wide
BMB_ASPECT_bmb_accum_bank = 1.25
export CORE_ASPECT_RATIO ?= $(or $(BMB_ASPECT_$(BMB_UNIT)),1)

# A small unit is sized by its pins rather than its cells
BMB_UTILIZATION_bmb_seq = 15
BMB_UTILIZATION_bmb_accum_bank = 30
export CORE_UTILIZATION ?= $(or $(BMB_UTILIZATION_$(BMB_UNIT)),40)
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# The macro placer pulls macros to the die edge by default. The result store's three table
# macros then sat in a column along the edge, in front of the densest pins, and global
# routing overflowed there (GRT-0116), so its macros are placed without that pull.
BMB_RTLMP_BOUNDARY_WT_bmb_result = 0
ifneq ($(BMB_RTLMP_BOUNDARY_WT_$(BMB_UNIT)),)
export RTLMP_BOUNDARY_WT = $(BMB_RTLMP_BOUNDARY_WT_$(BMB_UNIT))
endif

# A unit has thousands of ports (bmb_regs has 4,541), more than the die edge holds at the
# default spacing of two tracks, so pins may sit on every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The clock pin is placed first, with room on either side (syn/pnr_pins.tcl)
export PRE_IO_PLACEMENT_TCL = $(BMB_SYN_DIR)/pnr_pins.tcl

# Timing is repaired again after global routing, as the flow does by default. For the bank,
# hold repair there aims 40 ps above zero (syn/pnr_grt.tcl), because the clock reaches its
# macros about 20 ps later after detailed routing than global routing estimates, and the
# input ports into the macros' write data would lose that much hold slack.
BMB_GRT_HOLD_MARGIN_bmb_accum_bank = 40
export BMB_GRT_HOLD_MARGIN  = $(BMB_GRT_HOLD_MARGIN_$(BMB_UNIT))
export PRE_GLOBAL_ROUTE_TCL = $(BMB_SYN_DIR)/pnr_grt.tcl

endif
