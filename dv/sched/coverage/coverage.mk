# =============================================================================
# coverage.mk : scheduler coverage run and report
# =============================================================================

SCHED_COV_OUT        ?= $(BUILD_DIR)/tests/sched_coverage
SCHED_COV_LIST       ?= dv/sched/tests/list.txt
SCHED_COV_KNOWN      ?= dv/sched/tests/known_issues.txt
SCHED_COV_CONTROLS   ?= dv/sched/coverage/coverage.vlt
SCHED_COV_EXCLUSIONS ?= dv/sched/coverage/exclusions.txt
SCHED_TEST_PLAN      ?= doc/sched/test_plan.rst

.PHONY: coverage-sched coverage-sched-report

# The scheduler's test list runs once, built with coverage, and the report
# reads its data. A failed test fails the target as well, so CI can run this
# in place of test-sched.
coverage-sched:
	status=0; \
	COVERAGE=1 COVERAGE_CONTROLS=$(SCHED_COV_CONTROLS) TEST_LIST=$(SCHED_COV_LIST) \
	  KNOWN_ISSUES=$(SCHED_COV_KNOWN) UNIT_DIR=dv/sched TEST_OUT=$(SCHED_COV_OUT) \
	  BUILD_TIMEOUT=$(COV_BUILD_TIMEOUT) TEST_TIMEOUT=$(COV_TEST_TIMEOUT) \
	  dv/run_tests.sh verilator || status=1; \
	$(MAKE) --no-print-directory coverage-sched-report || status=1; \
	exit $$status

# Report alone, on the data of an earlier coverage-sched run. The top-level
# testbench elaborates every RTL file and gives the points. The unit
# testbenches add their hits.
coverage-sched-report:
	python3 dv/coverage/report.py --out $(SCHED_COV_OUT) --list $(SCHED_COV_LIST) \
	  --known $(SCHED_COV_KNOWN) --build unit:crn_sched_tb $(SCHED_F) \
	  --cover-dir dv/sched/sva/ --per-file-target --exclusions $(SCHED_COV_EXCLUSIONS) \
	  --plan $(SCHED_TEST_PLAN)
