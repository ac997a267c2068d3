VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD ?= build

TOP := fuj_dpd_top
RTL_F := rtl/fuj_dpd.f
CHK_F := rtl/fuj_dpd_chk.f
LINT_VLT := rtl/fuj_lint.vlt

# SHIPPED BUILDS
PARAMS_default := CFR_EN=1 FIFTH_EN=1 FARROW_EN=1
PARAMS_minimal := CFR_EN=0 FIFTH_EN=0 FARROW_EN=0
SHIPPED := default minimal

# Each option left out alone, linted and elaborated only
PARAMS_no_cfr := CFR_EN=0 FIFTH_EN=1 FARROW_EN=1
PARAMS_no_fifth := CFR_EN=1 FIFTH_EN=0 FARROW_EN=1
PARAMS_no_farrow := CFR_EN=1 FIFTH_EN=1 FARROW_EN=0
OPTION_BUILDS := no_cfr no_fifth no_farrow

# SIMULATION
# Simulations build without coverage. make coverage builds them again with
# SIM_COVERAGE=1 in a folder of its own, and every run then writes its own
# data file under SIM_COV_DIR, which make test sets per test, because several
# tests run their binary more than once.
# Verilator writes each clocked block as one C++ function unless told to
# split it, and gcc at -Os takes superlinear time on a function of several
# MB (over 1,100 CPU seconds on one file of the top-level default build,
# against 641 s for the whole build split), so every bench is split at 4,000
# statements a file and a function.
SIM_COVERAGE ?= 0
VFLAGS_COV := --coverage-line --coverage-user
VFLAGS_SPLIT := --output-split 4000 --output-split-cfuncs 4000

# Verilator's run-time library took 7 of the 26 CPU seconds of
# build-test_unit_cfr, and the same in every other build, so it is compiled
# once per set of flags into VLIB_CACHE and copied from there. The variable
# is exported, so that the mutant copies, which make calls in folders of their
# own, share the cache of the tree that called them.
VLIB_CACHE ?= $(BUILD)/infra/vlib
override VLIB_CACHE := $(abspath $(VLIB_CACHE))
export VLIB_CACHE
VFLAGS_VLIB := -MAKEFLAGS OBJCACHE=$(abspath dv/mk/vlib_cache.sh) -MAKEFLAGS VLIB_CACHE=$(VLIB_CACHE)
VFLAGS_SIM := --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -j 2 -O2 \
  $(VFLAGS_SPLIT) $(if $(filter 1,$(SIM_COVERAGE)),$(VFLAGS_COV)) $(VFLAGS_VLIB)

# A unit bench is compiled as one C++ file. The precompiled headers of a split
# build cost more than they save on a bench this small (17.8 against 25.9 CPU
# seconds for build-test_unit_cfr, with the same run time). The top-level,
# closed-loop and isolation benches stay split.
VFLAGS_ONE_FILE := -MAKEFLAGS VM_PARALLEL_BUILDS=0
VFLAGS_UNIT := $(VFLAGS_SIM) $(VFLAGS_ONE_FILE)

# The closed-loop and isolation benches run for minutes, so their model code
# is compiled by gcc at -O2 instead of the -Os of Verilator's make file (the
# -O2 of VFLAGS_SIM is Verilator's own level). test_iso_trace_wc took 46
# against 79 CPU seconds, for 11 more seconds of build, and test_adapt_op2 27
# against 45, for 34 more. The outputs of both runs were the same.
VFLAGS_FAST_RUN := -MAKEFLAGS OPT_FAST=-O2
VFLAGS_LONG := $(VFLAGS_SIM) $(VFLAGS_FAST_RUN)

SIM_COV_DIR ?= $(BUILD)/test/cov/other
sim_cov_path = $(abspath $(SIM_COV_DIR))
SIM_RUN_FLAGS := +verilator+rand+reset+2 $(if $(filter 1,$(SIM_COVERAGE)),+verilator+coverage+file+`mkdir -p \
  $(sim_cov_path) && mktemp -p $(sim_cov_path) sim_XXXXXX.dat`)

# Every simulation build depends on this file. It is rewritten only when
# VFLAGS_SIM, VFLAGS_UNIT or VFLAGS_LONG changes, so that a binary is never
# reused under other flags.
SIM_FLAGS := $(BUILD)/infra/vflags_sim

.PHONY: all lint elab test release-check formal mutants ci clean
all: lint elab test

$(SIM_FLAGS): FORCE
	@mkdir -p $(@D)
	@echo '$(VFLAGS_UNIT) $(VFLAGS_FAST_RUN)' | cmp -s - $@ || echo '$(VFLAGS_UNIT) $(VFLAGS_FAST_RUN)' > $@

.PHONY: FORCE
FORCE:

# LINT
lint: $(foreach b,$(SHIPPED),lint-verilator-$(b) lint-slang-$(b) lint-checkers-$(b))
lint: $(foreach b,$(OPTION_BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint-verilator-%: $(RTL_F) $(LINT_VLT)
	$(VERILATOR) --lint-only --quiet -Wall +1364-2005ext+v --top-module $(TOP) $(LINT_VLT) \
	  -f $(RTL_F) $(addprefix -G,$(PARAMS_$*))

lint-slang-%: $(RTL_F)
	$(SLANG) -q --std 1364-2005 -Werror --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_F)

lint-checkers-%: $(RTL_F) $(CHK_F) $(LINT_VLT)
	$(VERILATOR) --lint-only --quiet -Wall -sv --top-module $(TOP) $(LINT_VLT) \
	  -f $(RTL_F) -f $(CHK_F) $(addprefix -G,$(PARAMS_$*))

# Units built and tested alone, before they are instantiated at the top
UNITS_F := rtl/fuj_units.f
UNIT_TOPS := fuj_solver fuj_corr_acc fuj_obs_front fuj_capture fuj_sched
lint: $(addprefix lint-unit-,$(UNIT_TOPS))

lint-unit-%: $(UNITS_F) $(LINT_VLT)
	$(VERILATOR) --lint-only --quiet -Wall +1364-2005ext+v --top-module $* $(LINT_VLT) -f $(UNITS_F)
	$(SLANG) -q --std 1364-2005 -Werror --top $* -f $(UNITS_F)

# ELABORATION
# read_slang elaborates every instance on its own (eight chain copies at
# N_CHAIN=8), and the design is flattened before check so that a loop through
# a module boundary is seen.
elab: $(addprefix elab-,$(SHIPPED) $(OPTION_BUILDS)) elab-initial

elab_read = read_slang --keep-hierarchy --top $(TOP) $(addprefix -G ,$(PARAMS_$(1))) -f $(RTL_F); \
  hierarchy -check -top $(TOP)

# The flattened design is also written out for syn/cdc.py, which fails on a
# flop that samples the other clock outside the synchronizers it lists.
elab-%: $(RTL_F) syn/elab.ys syn/cdc.py
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p '$(call elab_read,$*); script syn/elab.ys; write_json $(BUILD)/elab/$*.json'
	$(PYTHON) syn/cdc.py --top $(TOP) $(BUILD)/elab/$*.json && rm $(BUILD)/elab/$*.json

elab: $(addprefix elab-unit-,$(UNIT_TOPS))

elab-unit-%: $(UNITS_F) syn/elab.ys
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/unit-$*.log \
	  -p 'read_slang --keep-hierarchy --top $* -f $(UNITS_F); hierarchy -check -top $*; script syn/elab.ys'

# The flow drops initial values without a warning, so the RTL must hold none.
elab-initial:
	@test -n "$(wildcard rtl/*.v)" || { echo "elab-initial: no RTL in rtl/"; exit 1; }
	@grep -nHP '^(?:(?!//).)*\binitial\b' $(wildcard rtl/*.v rtl/*.vh); rc=$$?; \
	  if [ $$rc -eq 0 ]; then echo "elab-initial: initial in RTL"; exit 1; fi; \
	  test $$rc -eq 1

# TESTS
# Every dv/mk/*.mk fragment appends its test names to TESTS and defines two
# rules for every test T:
#   build-T  compiles T only, into $(BUILD)/T or into a folder shared with the
#            tests that use the same binary. It depends on file targets only,
#            so a second call does nothing, and it creates its own folders.
#   T        depends on build-T and runs it. The testbench exits nonzero on a
#            failed check or on its cycle watchdog, and T fails only then.
# Simulations build with $(VERILATOR) $(VFLAGS_SIM), $(VFLAGS_UNIT) for a unit
# bench or $(VFLAGS_LONG) for a bench that runs for minutes (add --Mdir and the
# tops), and run with $(SIM_RUN_FLAGS). $(PARAMS_default) and $(PARAMS_minimal)
# hold the shipped parameter sets. The folders infra, elab, test, release,
# coverage and mutants under $(BUILD) are taken.
# make exits with 2 whatever failed, so the exit code cannot tell a compile
# error from a failed test. Both `make test` and the mutant runner call build-T
# first, and a failure there is a build error, never a kill. A wall-clock
# time-out (TEST_TIMEOUT seconds) is a failure and never a kill.
# A test that fails for a known reason stays in TESTS and is also named in
# TESTS_KNOWN_FAIL with a comment giving the reason, and KNOWN_FAIL_LINE_T
# holds an extended regular expression for the whole failure line of the
# check that fails (grep -x). It is still run and reported, and it is
# excused only when its run ended with make's exit code 2, its log holds one
# make error only, that of T's own recipe at exit code 1 (every named check
# exits 1 when it fails), and the log holds at least one failure line
# (TEST_FAIL_LINE), every one of which matches KNOWN_FAIL_LINE_T. Any other
# failure of a listed test, a time-out or a failed build fails `make test`,
# and so does a listed test that passes.
# A test too long for CI is also named in RELEASE_ONLY, with the reason, and
# then runs in `make release-check` instead of `make test`. RELEASE_CHECKS
# takes other targets for that run, such as long proofs.
TESTS :=
TESTS_KNOWN_FAIL :=
TEST_JOBS ?= 1
TEST_TIMEOUT ?= 1800
FORMAL :=
RELEASE_ONLY :=
RELEASE_CHECKS :=
-include $(sort $(wildcard dv/mk/*.mk))
RELEASE_TESTS := $(filter $(RELEASE_ONLY),$(TESTS))
TESTS := $(filter-out $(RELEASE_ONLY),$(TESTS))

# The closed-loop and isolation runs take minutes each, so they are started
# first and the short tests fill the jobs at the end.
TESTS_SLOW ?= test_adapt_% test_iso_% test_aclr_model%
TEST_ORDER = $(filter $(TESTS_SLOW),$(TESTS)) $(filter-out $(TESTS_SLOW),$(TESTS))

# Lines that the benches, bound checkers, checkers, Python and make print on a failure
TEST_FAIL_LINE := ^(FAIL|TB FAIL|ERROR|MISMATCH|Traceback)|%(Error|Fatal)|^make(\[[0-9]+\])?: \*\*\*

# $(1) folder under $(BUILD) with the results and logs, $(2) the tests run.
# A result line holds the exit code and the test, or "build" and the test
# when its build failed and it was not run.
test_summary = pass=0; fail=0; known=0; \
	known_line() { case $$1 in $(foreach t,$(TESTS_KNOWN_FAIL),($(t)) printf '%s' '$(KNOWN_FAIL_LINE_$(t))' ;;) esac; }; \
	while read rc t; do \
	  log=$(BUILD)/$(1)/$$t.log; \
	  case " $(TESTS_KNOWN_FAIL) " in *" $$t "*) k=1 ;; *) k=0 ;; esac; \
	  why=; \
	  if [ $$k -eq 1 ] && [ "$$rc" = 2 ]; then \
	    line=$$(known_line $$t); \
	    own="make(\[[0-9]+\])?: \*\*\* \[[^]]*: $$t\] Error 1"; \
	    lines=$$(grep -E '$(TEST_FAIL_LINE)' $$log | grep -vxE "$$own"); \
	    if [ -z "$$line" ]; then why="has no KNOWN_FAIL_LINE_$$t"; \
	    elif [ "$$(grep -cE '^make(\[[0-9]+\])?: \*\*\*' $$log)" != 1 ] || \
	      [ "$$(grep -cxE "$$own" $$log)" != 1 ]; then why="did not fail with exit code 1 in its own recipe"; \
	    elif [ -z "$$lines" ]; then why="printed no failure line"; \
	    elif printf '%s\n' "$$lines" | grep -qvxE "$$line"; then why="failed outside its known failure"; \
	    fi; \
	  elif [ $$k -eq 1 ]; then why="ended with exit code $$rc"; \
	  fi; \
	  if [ "$$rc" = 0 ] && [ $$k -eq 0 ]; then echo "PASS $$t"; pass=$$((pass+1)); \
	  elif [ "$$rc" = 0 ]; then echo "FAIL $$t passes but is in TESTS_KNOWN_FAIL"; fail=$$((fail+1)); \
	  elif [ "$$rc" = build ]; then echo "FAIL $$t did not build"; fail=$$((fail+1)); \
	  elif [ $$k -eq 1 ] && [ -z "$$why" ]; then echo "KNOWN FAIL $$t, see $$log"; known=$$((known+1)); \
	  else \
	    if [ "$$rc" = 124 ]; then echo "FAIL $$t timed out"; \
	    elif [ -n "$$why" ]; then echo "FAIL $$t is a known failure but $$why"; \
	    else echo "FAIL $$t"; fi; \
	    tail -n 30 $$log | sed 's/^/  | /'; fail=$$((fail+1)); \
	  fi; \
	done < $(BUILD)/$(1)/results; \
	echo "known failures, not counted: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0 && test $$((pass+known)) -eq $(words $(2))

# Each test is a make job of its own that starts once its build is done, so
# that short tests run while the long builds still compile. With TEST_JOBS
# empty, the jobs come from the job server of the calling make.
test:
	@test -n "$(strip $(TESTS))" || { echo "test: no test in TESTS (dv/mk/*.mk)"; exit 1; }
	@rm -rf $(BUILD)/test && mkdir -p $(BUILD)/test && date +%s > $(BUILD)/test/start
	-@$(MAKE) --no-print-directory -k $(if $(TEST_JOBS),-j$(TEST_JOBS)) \
	  $(patsubst %,$(BUILD)/test/%.rc,$(TEST_ORDER))
	@for t in $(TESTS); do cat $(BUILD)/test/$$t.rc 2>/dev/null || echo "build $$t"; done \
	  > $(BUILD)/test/results
	@$(call test_summary,test,$(TESTS))

$(BUILD)/test/%.rc: build-%
	@timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory SIM_COV_DIR=$(BUILD)/test/cov/$* $* \
	  > $(BUILD)/test/$*.log 2>&1; echo "$$? $*" > $@

# RELEASE CHECK
# Runs that CI cannot hold, made before a release. Known failures are reported
# as in make test.
RELEASE_TIMEOUT ?= 7200

release-check:
	@test -n "$(strip $(RELEASE_TESTS) $(RELEASE_CHECKS))" || { echo "release-check: nothing to run"; exit 1; }
	@rm -rf $(BUILD)/release && mkdir -p $(BUILD)/release
	@test -z "$(strip $(RELEASE_TESTS))" || \
	  $(MAKE) --no-print-directory -k -j$(or $(TEST_JOBS),1) $(addprefix build-,$(RELEASE_TESTS)) || true
	@printf '%s\n' $(RELEASE_TESTS) $(RELEASE_CHECKS) | xargs -P $(or $(TEST_JOBS),1) -I % sh -c 'timeout $(RELEASE_TIMEOUT) \
	  $(MAKE) --no-print-directory SIM_COV_DIR=$(BUILD)/release/cov/% % > $(BUILD)/release/%.log 2>&1; echo "$$? %"' \
	  > $(BUILD)/release/results
	@$(call test_summary,release,$(RELEASE_TESTS) $(RELEASE_CHECKS))

# FORMAL
# Proof fragments append their targets to FORMAL. Each target passes only when
# every sby task in it ends in PASS, so an undecided or failed proof fails it.
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla

formal:
	@test -n "$(strip $(FORMAL))" || { echo "formal: no proof in FORMAL (dv/mk/*.mk)"; exit 1; }
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool is not on PATH"; exit 1; }; \
	done
	$(MAKE) --no-print-directory -k $(FORMAL)

# MUTANTS
# Rows of dv/mutants/mutants.tsv are applied to copies under $(BUILD)/mutants,
# one make job a row. The baseline runs on the unchanged tree run here in
# $(BUILD), each a job of its own, and reuse what make test built. With
# MUTANT_JOBS empty, the jobs come from the job server of the calling make.
MUTANT_IDS ?=
MUTANT_JOBS ?= 1
MUTANT_OUT := $(BUILD)/mutants
MUTANT_ROWS = $(or $(MUTANT_IDS),$(shell awk -F'\t' '/^m[0-9]/ { print $$1 }' dv/mutants/mutants.tsv))
MUTANT_BASES = $(shell dv/mutants/run.sh --bases $(MUTANT_IDS))
mutant_make = $(MAKE) --no-print-directory -k $(if $(MUTANT_JOBS),-j$(MUTANT_JOBS))

.PHONY: mutant-rows mutant-bases
mutants: $(if $(MUTANT_ROWS_DONE),,mutant-rows) mutant-bases
	@BUILD=$(BUILD) dv/mutants/run.sh --summary $(MUTANT_IDS)

mutant-rows:
	@test -n "$(strip $(MUTANT_ROWS))" || { echo "mutants: no row in dv/mutants/mutants.tsv"; exit 1; }
	@rm -rf $(MUTANT_OUT)/row && mkdir -p $(MUTANT_OUT)/row
	+-@$(mutant_make) $(patsubst %,$(MUTANT_OUT)/row/%.tsv,$(MUTANT_ROWS))

mutant-bases:
	@test -n "$(strip $(MUTANT_BASES))" || { echo "mutants: no baseline run for the rows $(MUTANT_IDS)"; exit 1; }
	@rm -rf $(MUTANT_OUT)/base && mkdir -p $(MUTANT_OUT)/base
	+-@$(mutant_make) $(patsubst %,$(MUTANT_OUT)/base/%.tsv,$(MUTANT_BASES))

$(MUTANT_OUT)/row/%.tsv:
	@BUILD=$(BUILD) dv/mutants/run.sh --one $* > $@.part && mv $@.part $@

$(MUTANT_OUT)/base/%.tsv:
	@BUILD=$(BUILD) dv/mutants/run.sh --base $* > $@.part && mv $@.part $@

# Surviving rows proved equal to the unchanged design (dv/mutants/equivalent.tsv)
mutants-equiv:
	BUILD=$(BUILD) dv/mutants/equiv.sh $(MUTANT_EQUIV_IDS)

# The rows drawn after the two-core timing of CI (m031 to m058) cost 2,182
# CPU s of copies and did not fit that budget, so make release-check runs
# them and CI runs the first thirty.
MUTANT_RELEASE := $(shell awk -F'\t' '/^m0(3[1-9]|4[0-9]|5[0-8])\t/ { print $$1 }' dv/mutants/mutants.tsv)
MUTANT_CI := $(filter-out $(MUTANT_RELEASE),$(shell awk -F'\t' '/^m[0-9]/ { print $$1 }' dv/mutants/mutants.tsv))
MUTANT_EQUIV_CI := $(filter-out $(MUTANT_RELEASE),$(shell awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/equivalent.tsv))
RELEASE_CHECKS += mutants-release

.PHONY: mutants-release
mutants-release:
	$(MAKE) --no-print-directory mutants MUTANT_IDS="$(MUTANT_RELEASE)"
	$(MAKE) --no-print-directory mutants-equiv MUTANT_EQUIV_IDS="$(filter $(MUTANT_RELEASE),$(shell awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/equivalent.tsv))"

# CI
# .ci/run makes every phase below in one make call, so that all phases draw
# their jobs from one job server. Each phase leaves its log, exit code and
# times in $(BUILD)/ci, and make ci fails when any phase failed or left no
# result. The mutant baselines reuse the builds of make test in this folder,
# so that phase waits for make test, while the mutant copies start at once.
CI_DIR := $(BUILD)/ci
CI_PHASES := long-builds lint-elab test formal mutant-rows mutants mutants-equiv
CI_TARGETS := $(addprefix ci-,$(CI_PHASES))
ci_args_long-builds = $(ISO_BIN)
ci_args_lint-elab := --output-sync=target lint elab
ci_args_test := test TEST_JOBS=
ci_args_formal := formal
ci_args_mutant-rows = mutant-rows MUTANT_JOBS= MUTANT_IDS="$(MUTANT_CI)"
ci_args_mutants = mutants MUTANT_JOBS= MUTANT_ROWS_DONE=1 MUTANT_IDS="$(MUTANT_CI)"
ci_args_mutants-equiv = mutants-equiv MUTANT_EQUIV_IDS="$(MUTANT_EQUIV_CI)"

.PHONY: ci $(CI_TARGETS)
ci: $(CI_TARGETS)
	@status=0; for p in $(CI_PHASES); do \
	  echo "==== $$p"; cat $(CI_DIR)/$$p.log 2>/dev/null; \
	done; \
	for p in $(CI_PHASES); do \
	  if [ -s $(CI_DIR)/$$p.result ]; then cat $(CI_DIR)/$$p.result; \
	  else echo "ci: $$p left no result"; status=1; fi; \
	  grep -q ' passed ' $(CI_DIR)/$$p.result 2>/dev/null || status=1; \
	done; \
	exit $$status

ci-mutants: | ci-test ci-mutant-rows

# The isolation bench is the longest build, and its runs end the test phase.
# It is built first, on its own, so that it does not wait behind the lint and
# proof jobs for a job slot, and make test starts once it is done.
ci-test: | ci-long-builds

# The phase time is its wall clock from its own start, and its CPU time is
# that of every process the phase waited for.
$(CI_TARGETS): SHELL := /bin/bash
$(CI_TARGETS): ci-%:
	@mkdir -p $(CI_DIR) && rm -f $(CI_DIR)/$*.result
	+@TIMEFORMAT='%R %U %S'; \
	{ time $(MAKE) --no-print-directory $(ci_args_$*) > $(CI_DIR)/$*.log 2>&1; \
	  echo $$? > $(CI_DIR)/$*.rc; } 2> $(CI_DIR)/$*.time; \
	read wall user sys < $(CI_DIR)/$*.time; \
	test "$$(cat $(CI_DIR)/$*.rc)" = 0 && verdict=passed || verdict=failed; \
	awk -v p=$* -v v=$$verdict -v w=$$wall -v u=$$user -v s=$$sys \
	  'BEGIN { printf "ci: %s %s in %.0f s, %.0f CPU s\n", p, v, w, u + s }' | tee $(CI_DIR)/$*.result

# UNIT TIMING
# Synthesis of one forward-path unit with the stock flow, then OpenSTA at the
# slow corner on the netlist (no placement, no wires). Not part of CI.
UNIT ?= fuj_sb_extract
SYNTH_UNIT_DIR = $(abspath $(BUILD))/synth-unit

synth-unit:
	@mkdir -p $(SYNTH_UNIT_DIR)
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/unit_config.mk) \
	  WORK_HOME=$(SYNTH_UNIT_DIR) UNIT=$(UNIT) synth > $(SYNTH_UNIT_DIR)/$(UNIT).synth.log 2>&1
	UNIT=$(UNIT) RES=$(SYNTH_UNIT_DIR)/results/asap7/$(UNIT)/base sta -no_splash -exit syn/sta_unit.tcl \
	  > $(SYNTH_UNIT_DIR)/$(UNIT).sta.log 2>&1
	@grep -E '^(wns|tns)|failing endpoints' $(SYNTH_UNIT_DIR)/$(UNIT).sta.log

clean:
	rm -rf $(BUILD)

# SYNTHESIS OF THE WHOLE DESIGN (outside CI)
-include syn/synth.mk

# LAYOUT, UNIT BY UNIT (outside CI)
-include syn/pnr.mk
