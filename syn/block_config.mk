SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT := $(abspath $(SYN_DIR)/..)
include $(SYN_DIR)/asap7.mk

export DESIGN_NAME = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)
export FLOW_VARIANT = full

# SOURCES
# Every block reads the whole file list. Parameters a block does not declare
# are ignored by the front end.
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter %.v,$(shell cat $(REPO_ROOT)/rtl/fuj_dpd.f)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export VERILOG_TOP_PARAMS = $(subst =, ,$(BLOCK_PARAMS))
export SYNTH_BLACKBOXES = $(BLOCK_PARTS)
export SDC_FILE = $(if $(filter fuj_dpd_top,$(BLOCK)),$(SYN_DIR)/fuj_dpd.sdc,$(SYN_DIR)/unit.sdc)

# SYNTHESIS
# Hierarchy is kept at every size. The default threshold of 1,000 gate
# equivalents needs an area for each black box, which a part synthesized in
# its own run does not have here.
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ABC_CLOCK_PERIOD_IN_PS = 2170
