# Forward path of one chain, bit-exact against the arithmetic of the
# interface specification, in both FIFTH_EN builds.
TESTS += test_unit_fwd3

FWD3_DIR := $(BUILD)/unit_fwd3
FWD3_RTL := rtl/fuj_fwd_path.v rtl/fuj_basis_gen.v rtl/fuj_sb_extract.v rtl/fuj_nco.v \
  rtl/fuj_qwave_rom.v rtl/fuj_sb_pd.v rtl/fuj_interp_comb.v rtl/fuj_interp_fir.v \
  rtl/fuj_upshift.v
FWD3_TB := dv/unit/fwd3/tb_fwd3.sv
FWD3_SEEDS := 1 2 3
FWD3_CYCLES := 6000
FWD3_BUILDS ?= 1 0

$(FWD3_DIR)/f%/Vtb_fwd3: $(SIM_FLAGS) $(FWD3_RTL) $(FWD3_TB) rtl/fuj_dpd_defs.vh rtl/fuj_rnd_sat.vh rtl/fuj_split_mul.vh
	@mkdir -p $(FWD3_DIR)/f$*
	$(VERILATOR) $(VFLAGS_UNIT) -Irtl --top-module tb_fwd3 -GFIFTH_EN=$* \
	  --Mdir $(FWD3_DIR)/f$* -o Vtb_fwd3 $(FWD3_TB) $(FWD3_RTL) > $(FWD3_DIR)/f$*/build.log 2>&1 \
	  || { tail -n 30 $(FWD3_DIR)/f$*/build.log; exit 1; }

.PHONY: build-test_unit_fwd3 test_unit_fwd3
build-test_unit_fwd3: $(foreach f,$(FWD3_BUILDS),$(FWD3_DIR)/f$(f)/Vtb_fwd3)

test_unit_fwd3: build-test_unit_fwd3
	@test -n "$(strip $(FWD3_BUILDS))" || { echo "test_unit_fwd3: no build selected"; exit 1; }
	@set -e; logs=""; \
	for f in $(FWD3_BUILDS); do for s in $(FWD3_SEEDS); do \
	  $(PYTHON) dv/unit/fwd3/fwd3_gen.py --seed $$s$$f --cycles $(FWD3_CYCLES) \
	    --out $(FWD3_DIR)/f$$f/stim_$$s.txt; \
	  $(FWD3_DIR)/f$$f/Vtb_fwd3 $(SIM_RUN_FLAGS) +stim=$(FWD3_DIR)/f$$f/stim_$$s.txt \
	    +log=$(FWD3_DIR)/f$$f/log_$$s.txt; \
	  logs="$$logs $(FWD3_DIR)/f$$f/log_$$s.txt"; \
	done; done; \
	$(PYTHON) dv/unit/fwd3/fwd3_check.py $$logs
