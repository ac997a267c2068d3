# NETLIST TESTS
# One build is synthesized by Yosys to a flat netlist (syn/netlist.ys) and run
# from an unknown state in Icarus. The capture SRAM
# tiles are black boxes in synthesis, and their behavioural model stands in
# for them in simulation. These targets are not part of make test.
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
netlist-test: test_netlist_xstart

NETLIST_READ = read_slang -D SYNTHESIS -D FUJ_ASAP7_MACROS --top $(TOP) $(addprefix -G ,$(NETLIST_PARAMS)) \
  --blackboxed-module fakeram7_2048x39 -f $(RTL_F) $(NETLIST_RAM)

NETLIST_SCRIPT = $(NETLIST_READ); script syn/netlist.ys; tee -o $(NETLIST_DIR)/stat.txt stat; \
  write_verilog -noattr $@.tmp

$(NETLIST_V): $(RTL_F) $(wildcard rtl/*.v rtl/*.vh) syn/netlist.ys $(NETLIST_RAM) dv/mk/top_netlist.mk
	@mkdir -p $(@D)
	TMPDIR=/tmp /usr/bin/time -f "yosys %e s %M KB" -o $(NETLIST_DIR)/synth.time \
	  $(YOSYS) -q -l $(NETLIST_DIR)/synth.log -p '$(NETLIST_SCRIPT)' > $(NETLIST_DIR)/synth.err 2>&1 || \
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
