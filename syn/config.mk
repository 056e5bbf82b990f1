# OpenROAD flow configuration of bmb_tcspc, default build, ASAP7 at the slow corner.
# Run through syn/synth.sh (make synth). BMB_RTL may point at another RTL folder.

BMB_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BMB_RTL     ?= $(abspath $(BMB_SYN_DIR)/../rtl)

export PLATFORM        = asap7
export DESIGN_NAME     = bmb_tcspc
export DESIGN_NICKNAME = bmb_tcspc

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

# Slow corner (SS, 0.63 V, 100 C). The flow builds LIB_FILES from the corner's cell
# libraries followed by ADDITIONAL_LIBS.
export CORNER = WC
