# CODE COVERAGE
# Every test that compiles a simulation is built again with coverage into
# $(BUILD)/coverage/sim and run with its own recipe, so new tests and RTL
# files are picked up without a change here.
#
# With --coverage-line, Verilator 5.052 counts a block point for every run of
# straight-line statements and a branch point for every arm of an if, a case
# item and each side of a ?: operator. Each point lists the source lines it
# spans. A line is covered when a point that spans it was hit, and the branch
# figure counts the if, else, else-if, case and ?: points. Verilator gives an
# if/else-if chain no branch point of its own, so its arms are counted from
# their block points. --coverage-user adds the cover properties of the bound
# checkers. Code in a generate branch that no build elaborates gets no point
# and is not counted.
#
# Only the data of passing tests are merged. dv/coverage/exclusions.txt holds
# one exclusion a line: the file, then lines N-M, function NAME, task NAME or
# match TEXT (quoted when it has spaces), then the reason. The report fails
# when excluded code was reached or an exclusion matches nothing.
# Every cover property of the checkers and every cover point that the top
# bench prints must be hit. A point that no test can reach is listed in the
# same file as "<file> cover NAME <reason>", and the report fails if it is hit.
# holes.txt lists every line and branch that no passing test reached.
COV_DIR := $(BUILD)/coverage
COV_SIM := $(COV_DIR)/sim
COV_RUN := $(COV_DIR)/run
COV_GOAL := 90
COV_JOBS ?= 2
COV_TIMEOUT ?= 3600
COV_EXCLUDE := dv/coverage/exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage
# COV_CFLAGS=-O0 compiles the instrumented models without C++ optimization,
# which trades run time for build time. An instrumented top-level model is
# about 126 MB of C++, and at the default -Os one of its four files had not
# compiled after 17 minutes on a loaded host.
COV_CFLAGS ?=
COV_VFLAGS := $(VFLAGS_SIM) --coverage-line --coverage-user $(if $(COV_CFLAGS),-CFLAGS $(COV_CFLAGS))

# The iso fault tests share one unfaulted run, which is made here once so
# that parallel runs do not race on it.
COV_SHARED_iso := $(COV_SIM)/iso/iso_base/pass
COV_SHARED_iso_BIN := $(COV_SIM)/iso/obj/Vfuj_tb_iso

# Run flags of one coverage run. Each simulation writes its own file, because
# several tests run their binary more than once. The backquotes reach the
# shell of the test recipe unexpanded.
cov_run_flags = $(SIM_RUN_FLAGS) +verilator+coverage+file+`mktemp -p $(abspath $(COV_RUN))/$(1) sim_XXXXXX.dat`

cov_make = $(MAKE) --no-print-directory BUILD=$(COV_SIM) VFLAGS_SIM='$(COV_VFLAGS)'

# Nothing is rebuilt after the build step, so that an RTL edit during the
# runs cannot start parallel builds of a shared binary.
cov_keep = -o $(COV_SHARED_iso_BIN) -o $(COV_SHARED_iso)

.PHONY: coverage coverage-build coverage-runs coverage-merge coverage-report
coverage:
	@rm -rf $(COV_RUN) $(COV_SHARED_iso) && mkdir -p $(COV_RUN)
	@date +%s > $(COV_RUN)/start
	@$(MAKE) --no-print-directory coverage-build
	@$(MAKE) --no-print-directory coverage-runs
	@$(MAKE) --no-print-directory coverage-merge
	@$(MAKE) --no-print-directory coverage-report

# Tests that build a simulation, then their instrumented builds
coverage-build:
	@mkdir -p $(COV_RUN)
	@printf '%s\n' $(or $(COV_TESTS),$(TESTS)) | xargs -P $(COV_JOBS) -I % sh -c \
	  '$(MAKE) --no-print-directory BUILD=$(COV_SIM) -B -n build-% 2>/dev/null | grep -q -F "$(VERILATOR) " && echo %' \
	  | sort > $(COV_RUN)/tests
	@echo "coverage: $$(wc -l < $(COV_RUN)/tests) tests with a simulation"
	@echo "coverage: building into $(COV_SIM), log in $(COV_RUN)/build.log"
	-@$(cov_make) -k -j$(COV_JOBS) $$(sed 's/^/build-/' $(COV_RUN)/tests) > $(COV_RUN)/build.log 2>&1

coverage-runs: $(COV_RUN)/shared
	@test -s $(COV_RUN)/tests || { echo "coverage: no test list, run coverage-build first"; exit 1; }
	@echo "coverage: running $(COV_JOBS) at a time"
	-@$(MAKE) --no-print-directory -k -j$(COV_JOBS) $$(sed 's|.*|$(COV_RUN)/&.rc|' $(COV_RUN)/tests)
	@cat $(COV_RUN)/shared > $(COV_RUN)/results
	@while read t; do echo "$$(cat $(COV_RUN)/$$t.rc 2>/dev/null || echo none) $$t"; done \
	  < $(COV_RUN)/tests >> $(COV_RUN)/results

# One file per passing test, then the merge
coverage-merge:
	@rm -f $(COV_RUN)/*.dat
	@while read rc t; do \
	  if [ "$$rc" = 0 ] && [ -n "$$(ls $(COV_RUN)/$$t/*.dat 2>/dev/null)" ]; then \
	    $(VERILATOR_COVERAGE) --write $(COV_RUN)/$$t.dat $(COV_RUN)/$$t/*.dat > $(COV_RUN)/$$t.merge.log 2>&1 \
	      || echo "coverage: $$t: data did not merge, see $(COV_RUN)/$$t.merge.log"; \
	  fi; \
	done < $(COV_RUN)/results
	@test -n "$$(ls $(COV_RUN)/*.dat 2>/dev/null)" || { echo "coverage: no test left coverage data"; exit 1; }
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_RUN)/*.dat > $(COV_RUN)/merge.log 2>&1
	@test ! -s $(COV_RUN)/start || echo "coverage: $$(( $$(date +%s) - $$(cat $(COV_RUN)/start) )) s from start to merge" \
	  | tee $(COV_RUN)/time

$(COV_RUN)/shared:
	@if grep -q '^test_iso_.*_c[0-9]' $(COV_RUN)/tests; then \
	  rm -rf $(COV_SHARED_iso) $(COV_RUN)/iso_base && mkdir -p $(COV_RUN)/iso_base; \
	  $(cov_make) -o $(COV_SHARED_iso_BIN) SIM_RUN_FLAGS='$(call cov_run_flags,iso_base)' $(COV_SHARED_iso) \
	    > $(COV_RUN)/iso_base.log 2>&1; echo "$$? iso_base" > $@; \
	else : > $@; fi

# One test with coverage
$(COV_RUN)/%.rc:
	@rm -rf $(COV_RUN)/$* && mkdir -p $(COV_RUN)/$*
	@timeout $(COV_TIMEOUT) $(cov_make) -o build-$* $(cov_keep) SIM_RUN_FLAGS='$(call cov_run_flags,$*)' $* \
	  > $(COV_RUN)/$*.log 2>&1; rc=$$?; echo "coverage: $$rc $*"; echo $$rc > $@

# The report alone, on the data of the last run
coverage-report:
	$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat --exclude $(COV_EXCLUDE) \
	  --results $(COV_RUN)/results --logs $(COV_RUN) --goal $(COV_GOAL) \
	  --known-fail "$(TESTS_KNOWN_FAIL)" --out $(COV_DIR)/report.txt --holes $(COV_DIR)/holes.txt
