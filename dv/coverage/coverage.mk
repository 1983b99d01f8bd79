# ============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# ============================================================================

# A test on the known-failure lists adds its data and does not fail the
# target. COVERAGE_TESTS runs a subset while a test is written, whose figures
# are not those of the target.
COVERAGE_DIR        ?= $(BUILD_DIR)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_PLAN       := doc/verification.rst
COVERAGE_MINIMUM    := 90
COVERAGE_TESTS      ?= $(TESTS)
VERILATOR_COVERAGE  ?= verilator_coverage

# Coverage counters slow the longest tests, so they get more time
COVERAGE_TEST_TIMEOUT ?= 1800

# Flags of the instrumented builds, set in the run below
ifdef CFX_COVERAGE
VERILATOR_TEST_FLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
$(foreach test,$(TESTS),$(eval $(test)_ARGS += +verilator+coverage+file+$(BUILD_DIR)/tests/$(test).dat))
endif

.PHONY: coverage
coverage:
	@rm -rf $(COVERAGE_DIR)/tests $(COVERAGE_DIR)/annotated
	@rm -f $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/report.txt
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory run-tests SELECTED="$(COVERAGE_TESTS)" CFX_COVERAGE=1 \
	  BUILD_DIR=$(COVERAGE_DIR) TEST_TIMEOUT=$(COVERAGE_TEST_TIMEOUT) || status=1; \
	data=$$(ls $(COVERAGE_DIR)/tests/*.dat 2> /dev/null); \
	if [ -n "$$data" ]; then \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $$data \
	    > $(COVERAGE_DIR)/merge.log 2>&1 \
	    && $(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated \
	      $(COVERAGE_DIR)/merged.dat >> $(COVERAGE_DIR)/merge.log 2>&1 \
	    || { echo "FAIL coverage: verilator_coverage failed, see $(COVERAGE_DIR)/merge.log"; status=1; }; \
	fi; \
	python3 scripts/coverage_report.py --data $(COVERAGE_DIR)/merged.dat \
	  --data-dir $(COVERAGE_DIR)/tests --tests "$(COVERAGE_TESTS)" \
	  $(addprefix --list ,$(BUILD_LISTS)) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan $(COVERAGE_PLAN) --checkers dv/checkers --minimum $(COVERAGE_MINIMUM) \
	  > $(COVERAGE_DIR)/report.txt || status=1; \
	cat $(COVERAGE_DIR)/report.txt; \
	echo "coverage run took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 0 ]; then echo "PASS coverage, report in $(COVERAGE_DIR)/report.txt"; \
	else echo "FAIL coverage, report in $(COVERAGE_DIR)/report.txt"; fi; \
	exit $$status
