# OBSERVATION FIFO PROOF
# Two marked writes A and B must each leave exactly once, B after A, and A
# within DEPTH + 2 read edges of its write, with resets of either side at
# any time. formal_fifo runs these tasks of dv/formal/fifo/fifo_order.sby:
#   pdr_ratio2_4  read clock at twice the write clock with aligned rising
#                 edges, as in the block, 4 entries, unbounded (abc pdr)
#   cover         free enables, 4 entries: B read behind A, and A waiting the
#                 full bound
# The longer tasks run as formal_fifo_long in make release-check:
#   pdr_ratio2    the same at 16 entries, unbounded (abc pdr)
#   bmc_async16   both clocks from free enables (any ratio and phase),
#                 16 entries, bounded at 40 global steps (abc bmc3)
#   pdr_async     free enables, 4 entries, unbounded (abc pdr)
FORMAL += formal_fifo
RELEASE_CHECKS += formal_fifo_long

FORMAL_FIFO_DIR := $(abspath $(BUILD))/formal_fifo
FORMAL_FIFO_SRC := dv/formal/fifo
FORMAL_FIFO_TASKS ?= pdr_ratio2_4 cover
FORMAL_FIFO_LONG := pdr_ratio2 bmc_async16 pdr_async
FORMAL_FIFO_DEPS := rtl/fuj_async_fifo.v rtl/fuj_sync.v rtl/fuj_rst_sync.v \
  $(FORMAL_FIFO_SRC)/fuj_async_fifo_fv.sv $(FORMAL_FIFO_SRC)/fifo_order.sby

# sby resolves the [files] paths from its working folder, so it runs in the
# folder of the .sby file.
$(FORMAL_FIFO_DIR)/%/PASS: $(FORMAL_FIFO_DEPS)
	@mkdir -p $(FORMAL_FIFO_DIR)
	cd $(FORMAL_FIFO_SRC) && TMPDIR=/tmp sby -f -d $(FORMAL_FIFO_DIR)/$* fifo_order.sby $* \
	  > $(FORMAL_FIFO_DIR)/$*.log 2>&1 || { tail -n 20 $(FORMAL_FIFO_DIR)/$*.log; exit 1; }
	@test -f $@ || { echo "formal_fifo: $* did not end in PASS"; exit 1; }

.PHONY: formal_fifo formal_fifo_long
formal_fifo: $(foreach t,$(FORMAL_FIFO_TASKS),$(FORMAL_FIFO_DIR)/$(t)/PASS)

formal_fifo_long: $(foreach t,$(FORMAL_FIFO_LONG),$(FORMAL_FIFO_DIR)/$(t)/PASS)
