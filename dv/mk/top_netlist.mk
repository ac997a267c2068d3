# NETLIST TESTS
# One build is synthesized by Yosys to a flat netlist (syn/netlist.ys) and run
# on the top-level bench and from an unknown state in Icarus. The capture SRAM
# tiles are black boxes in synthesis, and their behavioural model stands in
# for them in simulation. The bound checkers name RTL modules and are left
# out. These targets are not part of make test. They build for about 20
# minutes, so they run in make release-check.
IVERILOG ?= iverilog
VVP ?= vvp

NETLIST_PARAMS := N_CHAIN=2 FRAME_SLOTS=32 $(PARAMS_minimal)
NETLIST_DIR = $(BUILD)/netlist
NETLIST_V = $(NETLIST_DIR)/fuj_dpd_top_gates.v
NETLIST_SHELL := dv/netlist/fuj_dpd_top.sv
NETLIST_RAM := dv/models/fakeram7_2048x39.v
NETLIST_NAMES := N_CHAIN FRAME_SLOTS CFR_EN FIFTH_EN FARROW_EN

netlist_param = $(patsubst $(1)=%,%,$(filter $(1)=%,$(NETLIST_PARAMS)))
NETLIST_DEFINES := $(foreach p,$(NETLIST_NAMES),FUJ_NETLIST_$(p)=$(call netlist_param,$(p)))

.PHONY: netlist netlist-test
netlist: $(NETLIST_V)
netlist-test: test_netlist_xstart test_netlist_fwd_minimal
RELEASE_CHECKS += netlist-test

NETLIST_READ = read_slang -D SYNTHESIS -D FUJ_ASAP7_MACROS --top $(TOP) $(addprefix -G ,$(NETLIST_PARAMS)) \
  --blackboxed-module fakeram7_2048x39 -f $(RTL_F) $(NETLIST_RAM)

NETLIST_SCRIPT = $(NETLIST_READ); script syn/netlist.ys; tee -o $(NETLIST_DIR)/stat.txt stat; \
  write_verilog -noattr $@.tmp

# Yosys runs under an address-space cap so that on a shared host it fails
# alone instead of waking the out-of-memory killer. This run needs 1.1 GB.
NETLIST_MEM_CAP ?= 6000000000

$(NETLIST_V): $(RTL_F) $(wildcard rtl/*.v rtl/*.vh) syn/netlist.ys $(NETLIST_RAM) dv/mk/top_netlist.mk
	@mkdir -p $(@D)
	TMPDIR=/tmp prlimit --as=$(NETLIST_MEM_CAP) $(YOSYS) -q -l $(NETLIST_DIR)/synth.log -p '$(NETLIST_SCRIPT)' > $(NETLIST_DIR)/synth.err 2>&1 || \
	  { tail -n 30 $(NETLIST_DIR)/synth.log; exit 1; }
	mv $@.tmp $@

# X START
# Every flop and RAM word starts unknown, which is Icarus's default.
.PHONY: build-test_netlist_xstart test_netlist_xstart
build-test_netlist_xstart: $(NETLIST_DIR)/xstart/sim

$(NETLIST_DIR)/xstart/sim: $(NETLIST_V) $(NETLIST_SHELL) $(NETLIST_RAM) dv/tb/fuj_tb_xstart.sv
	@mkdir -p $(@D)
	$(IVERILOG) -g2012 -o $@ -s fuj_tb_xstart -I rtl $(addprefix -D,$(NETLIST_DEFINES)) \
	  $(addprefix -Pfuj_tb_xstart.,$(NETLIST_PARAMS)) $^ > $(@D)/build.log 2>&1 || \
	  { tail -n 30 $(@D)/build.log; exit 1; }

test_netlist_xstart: build-test_netlist_xstart
	$(VVP) -n $(NETLIST_DIR)/xstart/sim > $(NETLIST_DIR)/xstart/sim.log 2>&1; \
	  rc=$$?; cat $(NETLIST_DIR)/xstart/sim.log; test $$rc -eq 0
	grep -q '^XSTART PASS$$' $(NETLIST_DIR)/xstart/sim.log

# TOP-LEVEL TEST ON THE NETLIST
# test_fwd_minimal with its own script, bench and model check, at the two
# chains of the netlist build.
NETLIST_TOP = $(TOP_BUILD)/netlist

# The flat netlist turns into about 100 MB of C++, which took hours at the
# default -Os on a loaded host, so it is compiled without optimization.
# write_verilog marks every case it writes for a $pmux as parallel_case, and
# the random initial state makes such a select overlap before reset, which
# --assert stops on at time zero. The case checks are therefore left out of
# this build only.
NETLIST_CXX := $(addprefix -MAKEFLAGS ,OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0) --no-assert-case
NETLIST_MODEL_ARGS := --chains $(call netlist_param,N_CHAIN) --fifth $(call netlist_param,FIFTH_EN) \
  --cfr $(call netlist_param,CFR_EN) --farrow $(call netlist_param,FARROW_EN)

$(NETLIST_TOP)/obj/Vfuj_tb_top: $(NETLIST_V) $(NETLIST_SHELL) $(NETLIST_RAM) $(TOP_TB) $(TOP_VLT) $(SIM_FLAGS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_SIM) $(NETLIST_CXX) --timescale 1ps/1ps --top-module fuj_tb_top \
	  $(addprefix -G,$(NETLIST_PARAMS)) $(addprefix +define+,$(NETLIST_DEFINES)) +incdir+rtl $(TOP_VLT) \
	  $(NETLIST_V) $(NETLIST_SHELL) $(NETLIST_RAM) $(TOP_TB) --Mdir $(@D) -o Vfuj_tb_top \
	  > $(NETLIST_TOP)/build.log 2>&1 || { tail -n 40 $(NETLIST_TOP)/build.log; exit 1; }

.PHONY: build-test_netlist_fwd_minimal test_netlist_fwd_minimal
build-test_netlist_fwd_minimal: $(NETLIST_TOP)/obj/Vfuj_tb_top

test_netlist_fwd_minimal: build-test_netlist_fwd_minimal
	@rm -rf $(TOP_BUILD)/netlist_fwd_minimal && mkdir -p $(TOP_BUILD)/netlist_fwd_minimal
	$(PYTHON) dv/model/gen_case.py --seed 108 --test fwd_minimal $(NETLIST_MODEL_ARGS) \
	  --out $(TOP_BUILD)/netlist_fwd_minimal
	$(NETLIST_TOP)/obj/Vfuj_tb_top $(SIM_RUN_FLAGS) +verilator+seed+108 +SEED=108 \
	  +DIR=$(TOP_BUILD)/netlist_fwd_minimal +REQUIRE=$(TOP_COVER) \
	  +CYCLES=30000 +CNT_READ_EVERY=5000 +ADV_CHECK=1 > $(TOP_BUILD)/netlist_fwd_minimal/sim.log 2>&1; \
	  rc=$$?; cat $(TOP_BUILD)/netlist_fwd_minimal/sim.log; exit $$rc
	$(PYTHON) dv/model/check_top.py $(TOP_BUILD)/netlist_fwd_minimal $(NETLIST_MODEL_ARGS)
