# CODE COVERAGE
# make test builds every simulation with coverage and leaves the data of each
# test in $(BUILD)/test/cov/<test>, so new tests and RTL files are picked up
# without a change here. make coverage runs make test and then merges and
# reports. With COV_RUN_TESTS=0 it reuses the data of the last make test.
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
COV_DIR := $(BUILD)/coverage
COV_DATA := $(BUILD)/test/cov
COV_GOAL := 90
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_RUN_TESTS ?= 1
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage coverage-merge coverage-report
coverage:
ifeq ($(COV_RUN_TESTS),1)
	-@$(MAKE) --no-print-directory test
endif
	@$(MAKE) --no-print-directory coverage-merge
	@$(MAKE) --no-print-directory coverage-report

# One file per passing test, then the merge. A test that ran a simulation has a
# data folder, even when the simulation wrote nothing, and only those tests
# are scored.
coverage-merge:
	@test -s $(BUILD)/test/results || { echo "coverage: no results of make test in $(BUILD)/test"; exit 1; }
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@while read rc t; do \
	  files=$$(find $(COV_DATA)/$$t -name '*.dat' -size +0 2>/dev/null); \
	  if [ "$$rc" = 0 ] && [ -n "$$files" ]; then \
	    $(VERILATOR_COVERAGE) --write $(BUILD)/test/$$t.dat $$files > $(COV_DIR)/$$t.merge.log 2>&1 \
	      || echo "coverage: $$t: data did not merge, see $(COV_DIR)/$$t.merge.log"; \
	  fi; \
	done < $(BUILD)/test/results
	@while read rc t; do test ! -d $(COV_DATA)/$$t || echo "$$rc $$t"; done < $(BUILD)/test/results \
	  > $(COV_DIR)/results
	@test -n "$$(ls $(BUILD)/test/*.dat 2>/dev/null)" || { echo "coverage: no test left coverage data"; exit 1; }
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(BUILD)/test/*.dat > $(COV_DIR)/merge.log 2>&1
	@test ! -s $(BUILD)/test/start || echo "coverage: $$(( $$(date +%s) - $$(cat $(BUILD)/test/start) )) s from the start of make test to the merge" \
	  | tee $(COV_DIR)/time

# The report alone, on the data of the last merge
coverage-report:
	$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat --exclude $(COV_EXCLUDE) \
	  --builds $(BUILD) --results $(COV_DIR)/results --logs $(BUILD)/test --goal $(COV_GOAL) \
	  --known-fail "$(TESTS_KNOWN_FAIL)" --out $(COV_DIR)/report.txt --holes $(COV_DIR)/holes.txt
