SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT := $(abspath $(SYN_DIR)/..)
include $(SYN_DIR)/asap7.mk

# UNIT AND SIZE
# One unit per run. PNR_PARAMS holds NAME=VALUE pairs for its top, and
# PNR_CLOCKS pairs each clock of the specification with the port it enters.
PNR_UNIT ?= fuj_sched
PNR_PARAMS ?=
PNR_CLOCKS ?= clk_dp:clk
export PNR_CLOCKS
export PNR_OBS_PORTS ?=

export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export FLOW_VARIANT ?= base

# SOURCES
# Every run reads the whole file list, and the front end elaborates only the
# unit and what it instantiates.
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter %.v,$(shell cat $(REPO_ROOT)/rtl/fuj_dpd.f)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export VERILOG_TOP_PARAMS = $(subst =, ,$(PNR_PARAMS))
export SDC_FILE = $(SYN_DIR)/pnr.sdc

# SYNTHESIS
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
# The flow reads the mapping period from a literal -period in the SDC, which
# syn/pnr.sdc looks up per clock, so it is given here.
export ABC_CLOCK_PERIOD_IN_PS = 2170

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# REPORTS
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
