# Chain wrapper and coefficient banks with the bound checkers, in both
# FIFTH_EN builds.
TESTS += test_unit_chain

UNIT_CHAIN_DIR := $(BUILD)/unit_chain
UNIT_CHAIN_RTL := rtl/fuj_qwave_rom.v rtl/fuj_nco.v rtl/fuj_basis_gen.v rtl/fuj_sb_extract.v \
  rtl/fuj_sb_pd.v rtl/fuj_interp_fir.v rtl/fuj_upshift.v rtl/fuj_interp_comb.v \
  rtl/fuj_fwd_path.v rtl/fuj_coef_bank.v rtl/fuj_chain.v rtl/fuj_regs.v rtl/fuj_regs_chain.v
# The bind file also names modules outside the chain, so their sources are
# compiled but not instantiated.
UNIT_CHAIN_CHK := $(shell cat rtl/fuj_dpd_chk.f)
UNIT_CHAIN_TB := dv/unit/chain/tb_unit_chain.sv
UNIT_CHAIN_SEEDS := 1 2 3
UNIT_CHAIN_BUILDS ?= 1 0

$(UNIT_CHAIN_DIR)/f%/Vtb_unit_chain: $(SIM_FLAGS) $(UNIT_CHAIN_RTL) $(UNIT_CHAIN_CHK) $(UNIT_CHAIN_TB) \
    rtl/fuj_dpd_chk.f rtl/fuj_dpd_defs.vh rtl/fuj_rnd_sat.vh rtl/fuj_regmap.vh
	@mkdir -p $(UNIT_CHAIN_DIR)/f$*
	$(VERILATOR) $(VFLAGS_UNIT) -Irtl --top-module tb_unit_chain -GFIFTH_EN=$* \
	  --Mdir $(UNIT_CHAIN_DIR)/f$* -o Vtb_unit_chain $(UNIT_CHAIN_TB) $(UNIT_CHAIN_RTL) \
	  $(UNIT_CHAIN_CHK) > $(UNIT_CHAIN_DIR)/f$*/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_CHAIN_DIR)/f$*/build.log; exit 1; }

.PHONY: build-test_unit_chain test_unit_chain
build-test_unit_chain: $(foreach f,$(UNIT_CHAIN_BUILDS),$(UNIT_CHAIN_DIR)/f$(f)/Vtb_unit_chain)

test_unit_chain: build-test_unit_chain
	@test -n "$(strip $(UNIT_CHAIN_BUILDS))" || { echo "test_unit_chain: no build selected"; exit 1; }
	@set -e; for f in $(UNIT_CHAIN_BUILDS); do for s in $(UNIT_CHAIN_SEEDS); do \
	  $(UNIT_CHAIN_DIR)/f$$f/Vtb_unit_chain $(SIM_RUN_FLAGS) +seed=$$s; \
	done; done

# The same bench with the CFR live, where the chain latency is 80 and the
# bank clears and FLIP_PEND follow the CFR delay.
TESTS += test_unit_chain_cfr

UNIT_CHAIN_CFR_RTL := $(UNIT_CHAIN_RTL) rtl/fuj_cfr_rsq_rom.v rtl/fuj_cfr_gain.v \
  rtl/fuj_cfr_stage.v rtl/fuj_cfr.v

$(UNIT_CHAIN_DIR)/cfr_f%/Vtb_unit_chain: $(SIM_FLAGS) $(UNIT_CHAIN_CFR_RTL) $(UNIT_CHAIN_CHK) $(UNIT_CHAIN_TB) \
    rtl/fuj_dpd_chk.f rtl/fuj_dpd_defs.vh rtl/fuj_rnd_sat.vh rtl/fuj_regmap.vh
	@mkdir -p $(UNIT_CHAIN_DIR)/cfr_f$*
	$(VERILATOR) $(VFLAGS_UNIT) -Irtl --top-module tb_unit_chain -GFIFTH_EN=$* -GCFR_EN=1 \
	  --Mdir $(UNIT_CHAIN_DIR)/cfr_f$* -o Vtb_unit_chain $(UNIT_CHAIN_TB) $(UNIT_CHAIN_CFR_RTL) \
	  $(UNIT_CHAIN_CHK) > $(UNIT_CHAIN_DIR)/cfr_f$*/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_CHAIN_DIR)/cfr_f$*/build.log; exit 1; }

.PHONY: build-test_unit_chain_cfr test_unit_chain_cfr
build-test_unit_chain_cfr: $(UNIT_CHAIN_DIR)/cfr_f1/Vtb_unit_chain

test_unit_chain_cfr: build-test_unit_chain_cfr
	@set -e; for s in $(UNIT_CHAIN_SEEDS); do \
	  $(UNIT_CHAIN_DIR)/cfr_f1/Vtb_unit_chain $(SIM_RUN_FLAGS) +seed=$$s; \
	done

# The CFR bench without the fifth-order pair runs in make release-check only.
# A CFR build of this bench took about 240 CPU seconds, and CFR_EN 1 with
# FIFTH_EN 0 is an option build that the requirements leave to lint and
# elaboration.
TESTS += test_unit_chain_cfr_nofifth
RELEASE_ONLY += test_unit_chain_cfr_nofifth

.PHONY: build-test_unit_chain_cfr_nofifth test_unit_chain_cfr_nofifth
build-test_unit_chain_cfr_nofifth: $(UNIT_CHAIN_DIR)/cfr_f0/Vtb_unit_chain

test_unit_chain_cfr_nofifth: build-test_unit_chain_cfr_nofifth
	@set -e; for s in $(UNIT_CHAIN_SEEDS); do \
	  $(UNIT_CHAIN_DIR)/cfr_f0/Vtb_unit_chain $(SIM_RUN_FLAGS) +seed=$$s; \
	done
