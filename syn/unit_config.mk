SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT := $(abspath $(SYN_DIR)/..)
include $(SYN_DIR)/asap7.mk
UNIT ?= fuj_sb_extract
FIFTH ?= 1
CFR ?= 0

UNIT_FILES_fuj_basis_gen   := fuj_basis_gen.v
UNIT_FILES_fuj_sb_extract  := fuj_sb_extract.v fuj_nco.v fuj_qwave_rom.v
UNIT_FILES_fuj_nco         := fuj_nco.v fuj_qwave_rom.v
UNIT_FILES_fuj_sb_pd       := fuj_sb_pd.v
UNIT_FILES_fuj_interp_fir  := fuj_interp_fir.v
UNIT_FILES_fuj_upshift     := fuj_upshift.v fuj_qwave_rom.v
UNIT_FILES_fuj_interp_comb := fuj_interp_comb.v fuj_interp_fir.v fuj_upshift.v fuj_qwave_rom.v
UNIT_FILES_fuj_cfr_gain    := fuj_cfr_gain.v fuj_cfr_rsq_rom.v
UNIT_FILES_fuj_cfr_stage   := fuj_cfr_stage.v $(UNIT_FILES_fuj_cfr_gain)
UNIT_FILES_fuj_cfr         := fuj_cfr.v $(UNIT_FILES_fuj_cfr_stage)
UNIT_FILES_fuj_fwd_path    := fuj_fwd_path.v fuj_basis_gen.v fuj_sb_extract.v fuj_nco.v \
  fuj_qwave_rom.v fuj_sb_pd.v fuj_interp_comb.v fuj_interp_fir.v fuj_upshift.v \
  $(UNIT_FILES_fuj_cfr)
UNIT_FILES_fuj_coef_bank   := fuj_coef_bank.v
UNIT_FILES_fuj_regs_chain  := fuj_regs_chain.v
UNIT_FILES_fuj_regs        := fuj_regs.v fuj_regs_chain.v
UNIT_FILES_fuj_solver      := fuj_solver.v fuj_solver_seq.v fuj_solver_lzd.v fuj_solver_store.v \
  fuj_solver_mac.v fuj_solver_post.v fuj_rsqrt.v fuj_rsqrt_seed.v fuj_rsqrt_mul.v
UNIT_FILES_fuj_corr_acc    := fuj_corr_acc.v
UNIT_FILES_fuj_region_fir  := fuj_region_fir.v
UNIT_FILES_fuj_obs_front   := fuj_obs_front.v fuj_async_fifo.v fuj_rst_sync.v fuj_sync.v \
  fuj_qwave_rom.v fuj_region_fir.v
UNIT_FILES_fuj_regen       := fuj_regen.v fuj_basis_gen.v fuj_sb_extract.v fuj_nco.v \
  fuj_qwave_rom.v fuj_region_fir.v
UNIT_FILES_fuj_capture     := fuj_capture.v fuj_ram_sp.v $(UNIT_FILES_fuj_regen)
UNIT_FILES_fuj_sched       := fuj_sched.v fuj_sched_frame.v fuj_sched_resid.v fuj_sched_chain.v

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export FLOW_VARIANT ?= base
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/rtl/,$(UNIT_FILES_$(UNIT)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
ifeq ($(UNIT),fuj_interp_comb)
export VERILOG_TOP_PARAMS = FIFTH_EN $(FIFTH)
endif
ifeq ($(UNIT),fuj_fwd_path)
export VERILOG_TOP_PARAMS = FIFTH_EN $(FIFTH) CFR_EN $(CFR)
endif
export SDC_FILE = $(SYN_DIR)/unit.sdc

export SYNTH_ARGS ?= -noabc
export SYNTH_HIERARCHICAL ?= 0

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
