SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)
export FLOW_VARIANT = full

# SOURCES
# Every block reads the whole file list. Parameters a block does not declare
# are ignored by the front end.
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter %.v,$(shell cat $(REPO_ROOT)/rtl/fuj_dpd.f)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export VERILOG_DEFINES = -D FUJ_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(subst =, ,$(BLOCK_PARAMS))
export SYNTH_BLACKBOXES = $(BLOCK_PARTS)
export SDC_FILE = $(if $(filter fuj_dpd_top,$(BLOCK)),$(SYN_DIR)/fuj_dpd.sdc,$(SYN_DIR)/unit.sdc)

# SYNTHESIS
# Hierarchy is kept at every size. The default threshold of 1,000 gate
# equivalents needs an area for each black box, which a part synthesized in
# its own run does not have here.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ADDER_MAP_FILE =
export ABC_CLOCK_PERIOD_IN_PS = 2170

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# CAPTURE SRAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
