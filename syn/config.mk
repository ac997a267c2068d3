SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
include $(SYN_ROOT)/syn/asap7.mk

export DESIGN_NAME = fuj_dpd_top
export DESIGN_NICKNAME = fuj_dpd

# BUILD SIZE
# Layout runs at two chains. The full-size synthesis uses syn/block_config.mk.
N_CHAIN ?= 2
FRAME_SLOTS ?= 32
TOP_PARAMS ?= CFR_EN=0 FIFTH_EN=1 FARROW_EN=1
export FLOW_VARIANT ?= n$(N_CHAIN)

# SOURCES
export VERILOG_FILES = $(addprefix $(SYN_ROOT)/,$(filter %.v,$(shell cat $(SYN_ROOT)/rtl/fuj_dpd.f)))
export VERILOG_INCLUDE_DIRS = $(SYN_ROOT)/rtl
export VERILOG_TOP_PARAMS = N_CHAIN $(N_CHAIN) FRAME_SLOTS $(FRAME_SLOTS) $(subst =, ,$(TOP_PARAMS))
export SDC_FILE = $(SYN_ROOT)/syn/fuj_dpd.sdc

# SYNTHESIS
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
