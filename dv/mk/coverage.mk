# CODE COVERAGE
# make coverage runs make test again with SIM_COVERAGE=1 in a build folder of
# its own, where each test leaves its data in test/cov/<test>, so new tests
# and RTL files are picked up without a change here. It then merges and
# reports. With COV_RUN_TESTS=0 it reuses the data of the last such run.
# COV_CFLAGS is passed to the C++ compiler of those builds (for example -O0,
# which trades run time for build time on the large top-level models).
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
# Only the data of passing tests are merged. The unfaulted isolation run is
# made by the build step of make test, so its own data are not merged, but
# those of every faulted run compared with it are.
# dv/coverage/exclusions.txt holds one exclusion a line: the file, then lines
# N-M, function NAME, task NAME or match TEXT (quoted when it has spaces), then
# the reason. The report fails when excluded code was reached or an exclusion
# matches nothing.
# Every cover property of the checkers and every cover point that the top
# bench prints must be hit. A point that no test can reach is listed in the
# same file as "<file> cover NAME <reason>", and the report fails if it is hit.
# holes.txt lists every line and branch that no passing test reached.
COV_BUILD := $(BUILD)/coverage/build
COV_DIR := $(BUILD)/coverage/report
COV_DATA := $(COV_BUILD)/test/cov
COV_GOAL := 90
# Figures (line, branch) known to stay under the goal, each with its entry in
# the known issues. A listed figure under the goal is reported and passes, and
# one that reaches the goal fails until it is taken off the list.
COV_GOAL_KNOWN_MISS :=
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_RUN_TESTS ?= 1
COV_CFLAGS ?=
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage coverage-merge coverage-report
coverage:
ifeq ($(COV_RUN_TESTS),1)
	-@$(MAKE) --no-print-directory test BUILD=$(COV_BUILD) SIM_COVERAGE=1 \
	  $(if $(COV_CFLAGS),VFLAGS_COV="$(VFLAGS_COV) -CFLAGS $(COV_CFLAGS)")
endif
	@$(MAKE) --no-print-directory coverage-merge
	@$(MAKE) --no-print-directory coverage-report

# One data file per passing test, then the merge. A test that ran a
# simulation has a data folder, even when the simulation wrote nothing, and
# only those tests are scored. Data that do not merge fail the target.
coverage-merge:
	@test -s $(COV_BUILD)/test/results || { echo "coverage: no results of make coverage in $(COV_BUILD)/test"; exit 1; }
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR) && : > $(COV_DIR)/results
	@bad=0; while read rc t; do \
	  test -d $(COV_DATA)/$$t || continue; \
	  echo "$$rc $$t" >> $(COV_DIR)/results; \
	  files=$$(find $(COV_DATA)/$$t -name '*.dat' -size +0); \
	  if [ "$$rc" = 0 ] && [ -n "$$files" ]; then \
	    $(VERILATOR_COVERAGE) --write $(COV_BUILD)/test/$$t.dat $$files > $(COV_DIR)/$$t.merge.log 2>&1 \
	      || { echo "coverage: $$t: data did not merge, see $(COV_DIR)/$$t.merge.log"; bad=1; }; \
	  fi; \
	done < $(COV_BUILD)/test/results; \
	test $$bad -eq 0
	@test -n "$$(ls $(COV_BUILD)/test/*.dat 2>/dev/null)" || { echo "coverage: no test left coverage data"; exit 1; }
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_BUILD)/test/*.dat > $(COV_DIR)/merge.log 2>&1
	@test ! -s $(COV_BUILD)/test/start || echo "coverage: $$(( $$(date +%s) - $$(cat $(COV_BUILD)/test/start) )) s \
	  from the start of the tests to the merge" | tee $(COV_DIR)/time

# The report alone, on the data of the last merge
coverage-report:
	$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat --exclude $(COV_EXCLUDE) \
	  --builds $(COV_BUILD) --results $(COV_DIR)/results --logs $(COV_BUILD)/test --goal $(COV_GOAL) \
	  --known-miss "$(COV_GOAL_KNOWN_MISS)" --known-fail "$(TESTS_KNOWN_FAIL)" --out $(COV_DIR)/report.txt --holes $(COV_DIR)/holes.txt
