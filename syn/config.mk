export PLATFORM = asap7

# the full block by default, a unit or piece of it by DESIGN_NAME and VERILOG_TOP_PARAMS
export DESIGN_NAME ?= fw_ddg
VARIANT ?= 0

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= $(abspath $(SYN_DIR)/../rtl)
MACRO_RAM := $(RTL_DIR)/common/fw_ram_1r1w_macro.sv

# sources
RTL_FILES := $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/fw_ddg.f))
export VERILOG_FILES := $(filter-out $(MACRO_RAM),$(RTL_FILES)) $(MACRO_RAM)
export VERILOG_DEFINES = -D SYNTHESIS -D FW_ASAP7_MACROS
export VERILOG_TOP_PARAMS ?= VARIANT $(VARIANT)
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(REGFILE_LIB) $(addsuffix _BC.lib,$(HARD_BLOCKS))

# register file macros behind fw_ram_1r1w
REGFILE_LIB = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(addsuffix .lef,$(HARD_BLOCKS))
export ADDITIONAL_LIBS = $(REGFILE_LIB) $(addsuffix _WC.lib,$(HARD_BLOCKS))
export GDS_ALLOW_EMPTY = fake.*

# Hard blocks are routed pieces, each named by its results folder and cell in HARD_BLOCKS. The
# flow writes their abstract views with a timing library per corner, so each corner reads its
# own. syn/hard_blocks.tcl gives their instances the block cells, and renames the top of a block
# that takes a cell name of its own (BLOCK_CELL).
HARD_BLOCKS ?=
export ADDITIONAL_GDS = $(addsuffix 6_final.gds,$(dir $(HARD_BLOCKS)))
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/hard_blocks.tcl

# floorplan
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2

# The reset net is left unbuffered until placement, so the constraints cut its paths and the
# clock tree step times them again once repair_design has buffered it. The same step counts the
# port delays from the clock at a flop of the design.
export PRE_CTS_TCL = $(SYN_DIR)/after_place.tcl
