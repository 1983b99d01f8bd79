# ============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# ============================================================================

CFX_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CFX_RTL_DIR ?= $(abspath $(CFX_SYN_DIR)/../rtl)

export PLATFORM        = asap7
export DESIGN_NAME    ?= cfx_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# ---- Sources -----------------------------------------------------------------
# cfx_top.f names files relative to itself, as the -F option reads it.
CFX_LIST := $(shell sed -e 's@//.*@@' $(CFX_RTL_DIR)/cfx_top.f)

export VERILOG_FILES        ?= $(addprefix $(CFX_RTL_DIR)/,$(filter-out +%,$(CFX_LIST)))
export VERILOG_INCLUDE_DIRS  = $(addprefix $(CFX_RTL_DIR)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(CFX_LIST))))
export VERILOG_DEFINES       = -D CFX_ASAP7
export SDC_FILE              = $(CFX_SYN_DIR)/constraint.sdc

# ---- Synthesis ---------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# ABC maps module by module, because one flattened netlist of this size does
# not finish. Modules under the keep size are merged into their parents.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000

# Flop arrays up to 8,192 bits are accepted. The largest is the transmit
# fetch's 64-entry frame record queue (4,352 bits), which is written and read
# in the same cycle, so no single-port fakeram shape can hold it.
export SYNTH_MEMORY_MAX_BITS = 8192

# ---- Macros ------------------------------------------------------------------
# Every fakeram7 shape the RAM wrapper can pick. Unused shapes cost nothing.
CFX_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 \
             fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 \
             fakeram7_64x21

export ADDITIONAL_LEFS  = $(foreach macro,$(CFX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(CFX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ---- Corners -----------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---- Floorplan and placement -------------------------------------------------
# The AXI manager has more pins than the perimeter of a 40 % die can hold.
ifeq ($(DESIGN_NAME),cfx_axi_manager)
export CORE_UTILIZATION ?= 25
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55
