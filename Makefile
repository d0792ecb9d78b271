# =============================================================================
# Makefile : Cornet-RFM lint, test and synthesis targets
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
TOP       := crn_rfm_engine
BUILDS    := base tracker
BUILD_DIR := build
JOBS      ?= $(shell nproc)

BASE_F       ?= rtl/base.f
TRACKER_F    ?= rtl/tracker.f
TB_F         ?= dv/tb.f
UNIT_DIR     ?= dv/unit
TEST_LIST    ?= dv/tests/list.txt
KNOWN_ISSUES ?= dv/tests/known_issues.txt
LINT_WAIVERS ?= rtl/lint_waivers.vlt

# Simulation model of the register-file macro behind the RAM wrapper. The
# tracker build's file list leaves it out so that synthesis maps the macro;
# lint reads it, and the testbench's tracker list brings it to the tests.
MACRO_MODELS ?= dv/models/fakeregfile_32x46.sv
MACROS       := fakeregfile_32x46
TRACKER_TB_F ?= dv/tb/tracker.f

RTL_F_base         = $(BASE_F)
RTL_F_tracker      = $(TRACKER_F)
MODELS_base        =
MODELS_tracker     = $(MACRO_MODELS)
TRACKER_EN_base    = 0
TRACKER_EN_tracker = 1

export BASE_F TRACKER_F TRACKER_TB_F TB_F UNIT_DIR TEST_LIST KNOWN_ISSUES LINT_WAIVERS JOBS

.PHONY: ci lint test mutants mutants-engine mutants-sched clean

# The coverage run is the test list itself, built with coverage, so ci runs
# it in place of test. The steps are in the order in which .ci/run starts them.
ci: coverage lint elab test-sched test-sys formal mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%) lint-verilator-sched lint-slang-sched

lint-verilator-%:
	verilator --lint-only -Wall --top-module $(TOP) -GTRACKER_EN=$(TRACKER_EN_$*) \
	  $(LINT_WAIVERS) -f $(RTL_F_$*) $(MODELS_$*)
	@echo "lint $*: Verilator -Wall clean"

# A unique case keeps its default arm so that every output has a value in
# the unused encodings; unique still checks that no two arms overlap.
SLANG_WAIVERS := -Wno-case-redundant-default

lint-slang-%:
	slang --quiet --top $(TOP) -G TRACKER_EN=$(TRACKER_EN_$*) -Wextra -Werror \
	  $(SLANG_WAIVERS) -f $(RTL_F_$*) $(MODELS_$*)
	@echo "lint $*: slang -Wextra clean"

# The command scheduler, top crn_sched, has one build
SCHED_TOP     := crn_sched
SCHED_F       ?= rtl/sched.f
SCHED_WAIVERS := $(wildcard rtl/sched/lint_waivers.vlt)

lint-verilator-sched:
	verilator --lint-only -Wall --top-module $(SCHED_TOP) $(SCHED_WAIVERS) -f $(SCHED_F)
	@echo "lint sched: Verilator -Wall clean"

lint-slang-sched:
	slang --quiet --top $(SCHED_TOP) -Wextra -Werror $(SLANG_WAIVERS) -f $(SCHED_F)
	@echo "lint sched: slang -Wextra clean"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
.PHONY: test-engine

test: test-engine test-sched

test-engine:
	dv/run_tests.sh verilator

# -----------------------------------------------------------------------------
# Synthesis, elaboration checks and the simulator's test run. Layout (make
# pnr) and the netlist checks (make netlist-checks) run outside ci.
# -----------------------------------------------------------------------------
include tools/flow.mk
include formal/formal.mk
include dv/coverage.mk
include dv/sched/sched.mk
include dv/sched/coverage/coverage.mk
include dv/sys/sys.mk
include model/model.mk

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants: mutants-engine mutants-sched

mutants-engine:
	dv/mutants/run.sh

mutants-sched:
	MUTANT_TABLE=dv/sched/mutants/table.tsv MUTANT_OUT=$(BUILD_DIR)/mutants_sched \
	  MUTANT_LISTS="dv/sched/*.f" dv/mutants/run.sh

clean:
	rm -rf $(BUILD_DIR)
