# FULL-SIZE SYNTHESIS
# The design is synthesized bottom up. Each block in SYNTH_BLOCKS is
# synthesized once in a run of its own, with every other listed block as a
# black box, timed at the slow corner and written out as a timing model. A
# block is timed with the models of its parts, so the syntheses are
# independent and run side by side under make -j. Not part of CI.
SYNTH_PARAMS ?= N_CHAIN=8 FRAME_SLOTS=32 CFR_EN=1 FIFTH_EN=1 FARROW_EN=1
SYNTH_BLOCKS := fuj_cfr_stage fuj_sb_extract fuj_sb_pd fuj_interp_comb fuj_chain fuj_capture \
  fuj_regs fuj_align fuj_obs_front fuj_corr_acc fuj_solver
SYNTH_ALL := $(SYNTH_BLOCKS) $(TOP)
SYNTH_CLOCKS_fuj_obs_front := clk_dp:clk_dp clk_obs:clk_obs

# Blocks instantiated in each block, at any depth below it but not inside
# another part
SYNTH_PARTS_fuj_chain := fuj_cfr_stage fuj_sb_extract fuj_sb_pd fuj_interp_comb
SYNTH_PARTS_fuj_capture := fuj_sb_extract
SYNTH_PARTS_$(TOP) := fuj_chain fuj_capture fuj_regs fuj_align fuj_obs_front fuj_corr_acc fuj_solver
SYNTH_WORK = $(abspath $(BUILD))/synth
SYNTH_OUT = $(SYNTH_WORK)/out
SYNTH_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile
SYNTH_NLDM = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MACRO_LIBS = $(SYNTH_NLDM)/fakeram7_2048x39.lib
SYNTH_RTL := $(filter %.v,$(shell cat $(RTL_F)))
synth_sums = $(addprefix $(SYNTH_OUT)/,$(addsuffix .sum,$(SYNTH_PARTS_$(1))))
synth_clocks = $(or $(SYNTH_CLOCKS_$(1)),clk_dp:clk)
synth_timed = $(if $(filter $(TOP),$(1)),clk_dp clk_obs,$(foreach c,$(call synth_clocks,$(1)),$(firstword $(subst :, ,$(c)))))
synth_tree = $(foreach p,$(SYNTH_PARTS_$(1)),$(call synth_tree,$(p)) $(p))
synth_below = $(filter $(call synth_tree,$(1)),$(SYNTH_BLOCKS))
synth_empty :=
synth_space := $(synth_empty) $(synth_empty)
synth_comma := ,
synth_report = $(PYTHON) syn/report.py --top $(1) --work $(SYNTH_WORK) --blocks $(call synth_below,$(1)) \
  --parts $(foreach b,$(call synth_below,$(1)) $(1),$(b)=$(subst $(synth_space),$(synth_comma),$(strip $(SYNTH_PARTS_$(b))))) \
  --clocks $(call synth_timed,$(1))

# make synth-<block> runs one block with its parts and reports them.
.PHONY: synth synth-report synth-flow-check $(SYNTH_ALL:%=synth-%)
synth: synth-$(TOP)

$(SYNTH_ALL:%=synth-%): synth-%: $(SYNTH_OUT)/%.sum
	$(call synth_report,$*)

synth-flow-check:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }

# NETLIST PER BLOCK
# The flow writes a black box with its parameters, which OpenSTA cannot read,
# so they are stripped and every instance of a block shares one model. The
# instances differ only in CHAIN_ID (chain) and PAIR (extractor), which leave
# the logic depth unchanged.
$(SYNTH_ALL:%=$(SYNTH_OUT)/%.v): $(SYNTH_OUT)/%.v: $(SYNTH_RTL) syn/block_config.mk syn/asap7.mk syn/unit.sdc syn/fuj_dpd.sdc | synth-flow-check
	@mkdir -p $(SYNTH_OUT)
	$(SYNTH_FLOW) DESIGN_CONFIG=$(abspath syn/block_config.mk) WORK_HOME=$(SYNTH_WORK) \
	  BLOCK=$* BLOCK_PARAMS='$(SYNTH_PARAMS)' BLOCK_PARTS='$(filter-out $*,$(SYNTH_BLOCKS))' \
	  $(SYNTH_WORK)/results/asap7/$*/full/1_2_yosys.v > $(SYNTH_OUT)/$*.synth.log 2>&1 || \
	  { tail -n 30 $(SYNTH_OUT)/$*.synth.log; exit 1; }
	awk '/^ *[A-Za-z_][A-Za-z0-9_$$]* #\($$/ { sub(/ #\($$/, ""); cell = $$0; skip = 1; next } \
	  skip && /^ *\) / { sub(/^ *\) /, ""); print cell " " $$0; skip = 0; next } !skip' \
	  $(SYNTH_WORK)/results/asap7/$*/full/1_2_yosys.v > $@.tmp
	mv $@.tmp $@

# TIMING AND MODEL PER BLOCK
.SECONDEXPANSION:
$(SYNTH_ALL:%=$(SYNTH_OUT)/%.sum): $(SYNTH_OUT)/%.sum: $(SYNTH_OUT)/%.v $$(call synth_sums,$$*) syn/fuj_dpd.sdc
	$(file >$(SYNTH_OUT)/$*.sta.tcl,$(SYNTH_STA_TCL))
	$(file >$(SYNTH_OUT)/$*.sdc,$(SYNTH_BLOCK_SDC))
	STA_NETLIST=$< STA_TOP=$* STA_CLOCKS='$(call synth_timed,$*)' \
	  STA_CLOCK_PORTS='$(subst :, ,$(call synth_clocks,$*))' \
	  STA_SDC=$(if $(filter $(TOP),$*),$(abspath syn/fuj_dpd.sdc),$(SYNTH_OUT)/$*.sdc) \
	  STA_LIBS='$(SYNTH_MACRO_LIBS) $(foreach b,$(SYNTH_PARTS_$*),$(SYNTH_OUT)/$(b).lib)' \
	  STA_MODEL=$(if $(filter $(SYNTH_BLOCKS),$*),$(SYNTH_OUT)/$*.lib) STA_SUMMARY=$@.tmp \
	  /usr/bin/time -f "sta %e s %M KB" -o $(SYNTH_OUT)/$*.sta.time \
	  sta -no_splash -exit $(SYNTH_OUT)/$*.sta.tcl > $(SYNTH_OUT)/$*.sta.log 2>&1 || \
	  { tail -n 30 $(SYNTH_OUT)/$*.sta.log; exit 1; }
	mv $@.tmp $@

synth-report:
	$(call synth_report,$(TOP))

# BLOCK SDC
# Only the clocks are set, in phase, so that the crossings inside a block
# are timed. The ports of a block are timed in its parent through the
# block's model, so they get no delays here.
define SYNTH_BLOCK_SDC
set periods {clk_dp 2170 clk_obs 4340}
foreach {name port} $$::env(STA_CLOCK_PORTS) {
  create_clock -name $$name -period [dict get $$periods $$name] [get_ports $$port]
}
set resets [get_ports -quiet rst*]
if {[llength $$resets]} { set_false_path -from $$resets }
set_false_path -to [all_registers -async_pins]
endef

# UNIT TIMING WITH MACROS OR TWO CLOCKS
# The synth-unit rule times a unit against one clock named clk and the
# standard cells only. A unit with another clock or with SRAM macros is
# synthesized by synth-unit and timed again here, with the same input and
# output delays. Every port is on the first clock unless UNIT_PORT_CLOCKS
# moves it.
UNIT_CLOCKS_fuj_obs_front := clk_dp clk_obs
UNIT_PERIODS_fuj_obs_front := 2170 4340
UNIT_PORT_CLOCKS_fuj_obs_front := s_axis_orx_* clk_obs
UNIT_STA_DIR = $(abspath $(BUILD))/synth-unit
UNIT_STA_RES = $(UNIT_STA_DIR)/results/asap7/$(UNIT)/base
UNIT_STA_REP = $(UNIT_STA_DIR)/reports/asap7/$(UNIT)/base
UNIT_STA_CLOCKS = $(or $(UNIT_CLOCKS_$(UNIT)),clk)
UNIT_STA_PERIODS = $(or $(UNIT_PERIODS_$(UNIT)),2170)

.PHONY: synth-unit-sta synth-unit-report
synth-unit-sta: synth-flow-check
	@test -f $(UNIT_STA_RES)/1_2_yosys.v || { echo "synth-unit-sta: run make synth-unit UNIT=$(UNIT) first"; exit 1; }
	$(file >$(UNIT_STA_DIR)/sta.tcl,$(SYNTH_STA_TCL))
	$(file >$(UNIT_STA_DIR)/$(UNIT).sdc,$(SYNTH_UNIT_SDC))
	STA_NETLIST=$(UNIT_STA_RES)/1_2_yosys.v STA_TOP=$(UNIT) STA_SDC=$(UNIT_STA_DIR)/$(UNIT).sdc \
	  STA_CLOCKS='$(UNIT_STA_CLOCKS)' STA_PERIODS='$(UNIT_STA_PERIODS)' STA_PORT_CLOCKS='$(UNIT_PORT_CLOCKS_$(UNIT))' \
	  STA_LIBS='$(SYNTH_MACRO_LIBS)' STA_SUMMARY=$(UNIT_STA_DIR)/$(UNIT).sta.sum \
	  sta -no_splash -exit $(UNIT_STA_DIR)/sta.tcl > $(UNIT_STA_DIR)/$(UNIT).sta2.log 2>&1 || \
	  { tail -n 30 $(UNIT_STA_DIR)/$(UNIT).sta2.log; exit 1; }
	$(MAKE) --no-print-directory synth-unit-report

synth-unit-report:
	$(PYTHON) syn/report.py --top $(UNIT) --stat $(UNIT_STA_REP)/synth_stat.txt \
	  --sta $(UNIT_STA_DIR)/$(UNIT).sta.sum --clocks $(UNIT_STA_CLOCKS)

# STA SCRIPT
# The summary file is read by syn/report.py and ends with a line "end".
define SYNTH_STA_TCL
foreach lib [glob $$::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  if {![string match "*FAKE*" $$lib]} { read_liberty $$lib }
}
foreach lib $$::env(STA_LIBS) { read_liberty $$lib }
read_verilog $$::env(STA_NETLIST)
link_design $$::env(STA_TOP)

# A cell without a model is linked as an empty black box and leaves its paths
# untimed, so the run stops on one.
set boxes {}
foreach inst [get_cells -hierarchical *] {
  if {![get_property $$inst is_hierarchical] && [get_property $$inst liberty_cell] eq "NULL"} {
    lappend boxes [get_property $$inst ref_name]
  }
}
if {[llength $$boxes]} {
  puts "Error: no timing model for [lsort -unique $$boxes]"
  exit 1
}
read_sdc $$::env(STA_SDC)

set summary [open $$::env(STA_SUMMARY) w]
set clocks $$::env(STA_CLOCKS)

# Setup checks
sta::with_output_to_variable setup_text {
  check_setup -verbose -unconstrained_endpoints -no_clock -multiple_clock -loops -generated_clocks
}
puts $$setup_text
foreach line [split $$setup_text "\n"] {
  if {[regexp {There (?:are|is) ([0-9]+) (.*)\.$$} $$line all count what]} {
    puts $$summary "check $$count [string map {" " _} $$what]"
  }
}

# Worst path and failing endpoints per clock
foreach clock $$clocks {
  if {[llength [get_clocks -quiet $$clock]] == 0} {
    puts $$summary "missing $$clock"
    continue
  }
  puts "---- clock $$clock"
  set paths [find_timing_paths -path_delay max -path_group $$clock -group_path_count 1]
  if {[llength $$paths] == 0} {
    puts $$summary "worst $$clock none"
    continue
  }
  puts $$summary [format "worst %s %.1f" $$clock [get_property [lindex $$paths 0] slack]]

  set failing [find_timing_paths -path_delay max -path_group $$clock -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0]
  puts $$summary "failing $$clock [llength $$failing]"
  array unset worst
  array unset start
  foreach path $$failing {
    set pin [get_full_name [get_property $$path endpoint]]
    regsub {\[[0-9]+\]\$$_.*$$} $$pin {} group
    regsub {\$$_.*$$} $$group {} group
    regsub {\[[0-9]+\]$$} $$group {} group
    set slack [get_property $$path slack]
    if {![info exists worst($$group)] || $$slack < $$worst($$group)} {
      set worst($$group) $$slack
      set start($$group) [get_full_name [get_property $$path startpoint]]
    }
  }
  foreach group [lsort [array names worst]] {
    puts $$summary [format "group %s %.1f %s %s" $$clock $$worst($$group) $$group $$start($$group)]
  }

  # A report invalidates the path objects found above, so it comes last.
  report_checks -path_delay max -path_group $$clock -format full -digits 1
}

# Timing model for the parent
if {[info exists ::env(STA_MODEL)] && $$::env(STA_MODEL) ne ""} {
  write_timing_model -library_name $${::env(STA_TOP)}_model -cell_name $$::env(STA_TOP) $$::env(STA_MODEL)
}
puts $$summary "end"
close $$summary
endef

# UNIT SDC
# Inputs come from neighbouring flops (clock-to-output about 110 ps at WC) and
# outputs feed flops (setup about 30 ps). Resets are unbuffered before
# placement and are not timed. The clocks are in phase and every crossing
# is timed, as at the top level.
define SYNTH_UNIT_SDC
set clock_ports {}
foreach port $$::env(STA_CLOCKS) period $$::env(STA_PERIODS) {
  create_clock -name $$port -period $$period [get_ports $$port]
  lappend clock_ports $$port
}
set first [lindex $$clock_ports 0]

set resets [get_ports -quiet rst*]
set data_in [all_inputs]
foreach port [concat $$clock_ports] { set data_in [delete_from_list $$data_in [get_ports $$port]] }
if {[llength $$resets]} { set data_in [delete_from_list $$data_in $$resets] }
set_input_delay 110 -clock $$first $$data_in
set_output_delay 30 -clock $$first [all_outputs]
foreach {pattern clock} $$::env(STA_PORT_CLOCKS) {
  foreach port [get_ports $$pattern] {
    if {[get_property $$port direction] eq "input"} {
      set_input_delay 110 -clock $$clock $$port
    } else {
      set_output_delay 30 -clock $$clock $$port
    }
  }
}
if {[llength $$resets]} { set_false_path -from $$resets }
endef
