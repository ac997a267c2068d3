SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT := $(abspath $(SYN_DIR)/..)
UNIT ?= fuj_sb_extract
FIFTH ?= 1

UNIT_FILES_fuj_basis_gen   := fuj_basis_gen.v
UNIT_FILES_fuj_sb_extract  := fuj_sb_extract.v fuj_nco.v fuj_qwave_rom.v
UNIT_FILES_fuj_nco         := fuj_nco.v fuj_qwave_rom.v
UNIT_FILES_fuj_sb_pd       := fuj_sb_pd.v
UNIT_FILES_fuj_interp_fir  := fuj_interp_fir.v
UNIT_FILES_fuj_upshift     := fuj_upshift.v fuj_qwave_rom.v
UNIT_FILES_fuj_interp_comb := fuj_interp_comb.v fuj_interp_fir.v fuj_upshift.v fuj_qwave_rom.v
UNIT_FILES_fuj_fwd_path    := fuj_fwd_path.v fuj_basis_gen.v fuj_sb_extract.v fuj_nco.v \
  fuj_qwave_rom.v fuj_sb_pd.v fuj_interp_comb.v fuj_interp_fir.v fuj_upshift.v

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export FLOW_VARIANT ?= base
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/rtl/,$(UNIT_FILES_$(UNIT)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
ifneq ($(filter fuj_interp_comb fuj_fwd_path,$(UNIT)),)
export VERILOG_TOP_PARAMS = FIFTH_EN $(FIFTH)
endif
export SDC_FILE = $(SYN_DIR)/unit.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS ?= -noabc
export SYNTH_HIERARCHICAL ?= 0
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
