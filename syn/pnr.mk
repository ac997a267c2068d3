# LAYOUT
# Each unit in PNR_UNITS is taken through the whole flow in a run of its own,
# with syn/pnr_config.mk and syn/pnr.sdc, at the parameters in PNR_PARAMS_<unit>
# (two chains where the unit has chains). A run that fails leaves the others
# going, and the report then fails on its missing figures. Each run takes
# PNR_CORES threads, so runs must not be started side by side. Not part of CI.
PNR_UNITS ?= fuj_async_fifo fuj_nco fuj_sched fuj_coef_bank fuj_rsqrt \
  fuj_farrow fuj_cfr_gain fuj_solver_seq fuj_solver_store fuj_solver_post fuj_solver_mac \
  fuj_align_peak fuj_align_mul fuj_align_lane fuj_basis_gen fuj_cfr_stage
PNR_CORES ?= 3
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr_config.mk) NUM_CORES=$(PNR_CORES)

# SIZES AND CLOCKS PER UNIT
PNR_PARAMS_fuj_sched := N_CHAIN=2
PNR_PARAMS_fuj_align_mul := TAG_W=50
PNR_PARAMS_fuj_farrow := FARROW_EN=1
PNR_PARAMS_fuj_coef_bank := FIFTH_EN=1
PNR_PARAMS_fuj_cfr_stage := NALLOC=1
PNR_UTIL_fuj_sched := 11

# SPREAD FOR PIN ACCESS
# The first routing pass of every finished run was mostly end-of-line and
# spacing violations at M1 and M2 near the cell pins, with global
# routing far from full. These units get a larger die, a lower placement
# density and one free site on each side of every cell. The NCO at the
# defaults needed ten minutes a pass and still had 2,296 violations after
# three passes, the largest group of them M2 end-of-line keep-out.
PNR_SPREAD_UNITS := fuj_solver_post fuj_align_lane fuj_align_peak fuj_rsqrt fuj_nco
$(foreach u,$(PNR_SPREAD_UNITS),$(eval PNR_UTIL_$(u) := 30))
$(foreach u,$(PNR_SPREAD_UNITS),$(eval PNR_DENSITY_$(u) := 0.45))
$(foreach u,$(PNR_SPREAD_UNITS),$(eval PNR_PAD_$(u) := 1))
PNR_CLOCKS_fuj_async_fifo := clk_dp:clk_rd clk_obs:clk_wr
PNR_OBS_PORTS_fuj_async_fifo := rst_wr_n af_wr_*

pnr_comma := ,
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_clocks = $(or $(PNR_CLOCKS_$(1)),clk_dp:clk)

.PHONY: pnr pnr-report
pnr:
	-$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) --no-print-directory pnr-report

pnr-%: | synth-flow-check
	@mkdir -p $(PNR_WORK)/$*
	$(PNR_FLOW) WORK_HOME=$(PNR_WORK)/$* PNR_UNIT=$* PNR_PARAMS='$(PNR_PARAMS_$*)' \
	  PNR_CLOCKS='$(call pnr_clocks,$*)' PNR_OBS_PORTS='$(PNR_OBS_PORTS_$*)' \
	  $(if $(PNR_UTIL_$*),CORE_UTILIZATION=$(PNR_UTIL_$*)) \
	  $(if $(PNR_DENSITY_$*),PLACE_DENSITY=$(PNR_DENSITY_$*)) \
	  $(if $(PNR_PAD_$*),CELL_PAD_IN_SITES_DETAIL_PLACEMENT=$(PNR_PAD_$*)) \
	  > $(PNR_WORK)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_WORK)/$*/flow.log; exit 1; }

pnr-report:
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) $(foreach u,$(PNR_UNITS),$(u):$(subst $(pnr_space),$(pnr_comma),$(strip \
	  $(PNR_PARAMS_$(u)))):$(subst $(pnr_space),$(pnr_comma),$(strip $(foreach c,$(call pnr_clocks,$(u)),$(firstword $(subst :, ,$(c)))))))
