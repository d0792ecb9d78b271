# =============================================================================
# coverage.mk : coverage run and report
# =============================================================================

COV_OUT        ?= $(BUILD_DIR)/tests/coverage
COV_EXCLUSIONS ?= dv/coverage/exclusions.txt
TEST_PLAN      ?= doc/test_plan.rst

# A coverage build compiles more code than a plain one and its tests run
# slower, so both get longer than the runner's default time limits
COV_BUILD_TIMEOUT ?= 3600
COV_TEST_TIMEOUT  ?= 1200

.PHONY: coverage coverage-report

# The test list runs once, built with coverage, and the report reads its data.
# A failed test fails the target as well, so CI can run this in place of test.
coverage:
	status=0; \
	COVERAGE=1 TEST_OUT=$(COV_OUT) BUILD_TIMEOUT=$(COV_BUILD_TIMEOUT) \
	  TEST_TIMEOUT=$(COV_TEST_TIMEOUT) dv/run_tests.sh verilator || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# Report alone, on the data of an earlier run with COVERAGE=1
coverage-report:
	python3 dv/coverage/report.py --out $(COV_OUT) --list $(TEST_LIST) \
	  --known $(KNOWN_ISSUES) --build base $(BASE_F) --build tracker $(TRACKER_F) \
	  --cover-dir dv/cover/ --exclusions $(COV_EXCLUSIONS) --plan $(TEST_PLAN)
