# Solver unit test: random and directed systems against a double-precision
# solve, with the bound checker.
TESTS += test_solver

UNIT_SOLVER_DIR := $(BUILD)/unit_solver
UNIT_SOLVER_BIN := $(UNIT_SOLVER_DIR)/obj/Vfuj_solver_tb
UNIT_SOLVER_RTL := rtl/fuj_solver.v rtl/fuj_solver_seq.v rtl/fuj_solver_mac.v \
  rtl/fuj_solver_post.v rtl/fuj_solver_lzd.v rtl/fuj_solver_store.v rtl/fuj_rsqrt.v \
  rtl/fuj_rsqrt_mul.v rtl/fuj_rsqrt_seed.v
UNIT_SOLVER_INC := rtl/fuj_dpd_defs.vh rtl/fuj_solver_defs.vh rtl/fuj_solver_rnd.vh
UNIT_SOLVER_TB := rtl/fuj_solver_chk.sv rtl/fuj_solver_chk_bind.sv rtl/fuj_solver_post_chk.sv \
  rtl/fuj_solver_post_chk_bind.sv dv/unit/solver/fuj_solver_tb.sv
UNIT_SOLVER_SEED ?= 1
UNIT_SOLVER_RANDOM ?= 200

$(UNIT_SOLVER_BIN): $(SIM_FLAGS) $(UNIT_SOLVER_RTL) $(UNIT_SOLVER_INC) $(UNIT_SOLVER_TB)
	@mkdir -p $(UNIT_SOLVER_DIR)/obj
	$(VERILATOR) $(VFLAGS_UNIT) -Irtl --top-module fuj_solver_tb --Mdir $(UNIT_SOLVER_DIR)/obj \
	  $(UNIT_SOLVER_RTL) $(UNIT_SOLVER_TB) > $(UNIT_SOLVER_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_SOLVER_DIR)/build.log; exit 1; }

.PHONY: build-test_solver test_solver
build-test_solver: $(UNIT_SOLVER_BIN)

test_solver: build-test_solver
	$(PYTHON) dv/unit/solver/solver_gen.py --seed $(UNIT_SOLVER_SEED) --random $(UNIT_SOLVER_RANDOM) \
	  --out $(UNIT_SOLVER_DIR)/cases.txt --meta $(UNIT_SOLVER_DIR)/cases.json
	$(UNIT_SOLVER_BIN) $(SIM_RUN_FLAGS) +cases=$(UNIT_SOLVER_DIR)/cases.txt \
	  +results=$(UNIT_SOLVER_DIR)/results.txt
	$(PYTHON) dv/unit/solver/solver_check.py --meta $(UNIT_SOLVER_DIR)/cases.json \
	  --results $(UNIT_SOLVER_DIR)/results.txt
