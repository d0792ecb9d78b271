# =============================================================================
# formal.mk : SymbiYosys proofs and their concurrent SVA runs
# =============================================================================

FORMAL_SRC     := formal
FORMAL_DIR     := $(BUILD_DIR)/formal
FORMAL_JOBS    ?= $(JOBS)
FORMAL_TIMEOUT ?= 900
FORMAL_PROOFS  := crn_credit_timer_bound crn_act_account crn_bank_guard crn_cmd_arbiter \
                  crn_trk_pipe crn_vrr_gen crn_credit_timer crn_refresh_seq
FORMAL_TESTS   := $(FORMAL_SRC)/sva_tests.txt
FORMAL_KNOWN   := $(FORMAL_SRC)/known_issues.txt

# Unit testbenches that carry the concurrent form of the proven properties
FORMAL_UNIT_SVA := crn_guard_tb:crn_bank_guard_props_sva \
                   crn_arbiter_tb:crn_cmd_arbiter_props_sva \
                   crn_refresh_tb:crn_credit_timer_props_sva \
                   crn_refresh_tb:crn_refresh_seq_props_sva \
                   crn_account_tb:crn_act_account_props_sva \
                   crn_tracker_tb:crn_vrr_gen_props_sva \
                   crn_tracker_tb:crn_trk_pipe_props_sva

# Checkers whose units are in the base build
FORMAL_BASE_SVA := crn_bank_guard_props_sva crn_cmd_arbiter_props_sva crn_credit_timer_props_sva \
                   crn_refresh_seq_props_sva crn_act_account_props_sva

.PHONY: formal formal-proofs formal-sva $(FORMAL_PROOFS:%=formal-%)

formal: formal-proofs formal-sva formal-sched

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# Every task of every .sby file must end in PASS. A failed, undecided or
# timed-out task fails the target, and so does a missing status file. A line
# of known_issues.txt is "proof:task | expected failure | reason". Its task
# may end in PASS, or in FAIL with every failed-assertion line of its log
# matching the expected failure, an extended regular expression, and is then
# not counted. Any other result of it fails the target all the same.
#
# The proof files run as the jobs of one make of FORMAL_JOBS jobs, whose job
# server sby joins, so the tasks of every file share FORMAL_JOBS processes.
# FORMAL_PROOFS lists the files with the longest tasks first, so that the
# many short tasks of the guard fill the cores while those finish.
formal-proofs:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_PROOFS:%=formal-%) || status=1; \
	printf '%-40s %-8s %-8s %s\n' task status seconds note; \
	for proof in $(FORMAL_PROOFS); do \
	  for dir in $(FORMAL_DIR)/$$proof/task_*; do \
	    task=$$proof:$${dir##*/task_}; \
	    result=$$(cat "$$dir/status" 2>/dev/null | cut -d' ' -f1); \
	    seconds=$$(sed -n 's/.*Elapsed clock time .*(\([0-9]*\)).*/\1/p' "$$dir/logfile.txt" 2>/dev/null | tail -n 1); \
	    note=; \
	    known=$$(grep -m 1 "^$$task | " $(FORMAL_KNOWN) 2>/dev/null || true); \
	    if [[ -n $$known ]]; then \
	      known=$${known#* | }; \
	      pattern=$${known% | *}; \
	      failures=$$(grep 'Assert failed in' "$$dir/logfile.txt" 2>/dev/null || true); \
	      if [[ $$result == PASS ]]; then \
	        note="known issue, passed"; \
	      elif [[ $$result == FAIL && -n $$failures ]] && ! grep -qvE -- "$$pattern" <<< "$$failures"; then \
	        note="known issue, failed as expected"; \
	      else \
	        note="not the known issue's failure \"$$pattern\""; \
	        status=1; \
	      fi; \
	    else \
	      [[ $$result == PASS ]] || status=1; \
	    fi; \
	    printf '%-40s %-8s %-8s %s\n' "$$task" "$${result:-NONE}" "$${seconds:--}" "$$note"; \
	  done; \
	done; \
	[[ $$status == 0 ]] || { echo "formal: a proof did not pass"; exit 1; }; \
	echo "formal: every proof passed, known issues aside"

# FORMAL_TIMEOUT limits the processor time of every process of a proof file,
# which a machine with fewer cores than jobs does not stretch. The wall-clock
# limit, four times longer, only ends a proof file that waits on nothing.
$(FORMAL_PROOFS:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$*
	@mkdir -p $(FORMAL_DIR)/$*
	@echo "formal $*: sby, log in $(FORMAL_DIR)/$*.log"
	+@cd $(FORMAL_SRC) && TMPDIR=/tmp timeout $$(($(FORMAL_TIMEOUT) * 4)) bash -c \
	  'ulimit -c 0 && ulimit -S -t $(FORMAL_TIMEOUT) && ulimit -H -t $$(($(FORMAL_TIMEOUT) + 10)) && exec "$$@"' \
	  sby sby -f -j $(FORMAL_JOBS) --prefix $(CURDIR)/$(FORMAL_DIR)/$*/task $*.sby \
	  > $(CURDIR)/$(FORMAL_DIR)/$*.log 2>&1 \
	  || { grep -E 'DONE|failed|Unreached|ERROR' $(CURDIR)/$(FORMAL_DIR)/$*.log | tail -n 20; \
	       grep -q '^$*:[^ ]* | ' $(CURDIR)/$(FORMAL_KNOWN) \
	         || { echo "formal $*: sby failed or timed out"; exit 1; }; \
	       echo "formal $*: a task failed, see the known issues"; }

# -----------------------------------------------------------------------------
# Concurrent SVA in the simulator
# -----------------------------------------------------------------------------
# The unit testbenches and the base build run with the bound property
# checkers added to their file lists.
formal-sva:
	@rm -rf $(FORMAL_DIR)/sim
	@mkdir -p $(FORMAL_DIR)/sim/unit
	@for pair in $(FORMAL_UNIT_SVA); do \
	  list=$(FORMAL_DIR)/sim/unit/$${pair%%:*}.f; \
	  [[ -f $$list ]] || cp $(UNIT_DIR)/$${pair%%:*}.f $$list; \
	  echo $(FORMAL_SRC)/$${pair#*:}.sv >> $$list; \
	done
	@{ cat $(TB_F); for checker in $(FORMAL_BASE_SVA); do echo $(FORMAL_SRC)/$$checker.sv; done; } \
	  > $(FORMAL_DIR)/sim/tb.f
	TEST_OUT=$(FORMAL_DIR)/sim/out $(MAKE) --no-print-directory test-sim \
	  TEST_LIST=$(FORMAL_TESTS) UNIT_DIR=$(FORMAL_DIR)/sim/unit TB_F=$(FORMAL_DIR)/sim/tb.f \
	  KNOWN_ISSUES=$(FORMAL_DIR)/sim/no_known_issues

# -----------------------------------------------------------------------------
# Scheduler proofs and their concurrent SVA runs
# -----------------------------------------------------------------------------
FORMAL_SCHED_SRC    := formal/sched
FORMAL_SCHED_DIR    := $(FORMAL_DIR)/sched
FORMAL_SCHED_PROOFS := crn_sched_queue crn_sched_bank_table
FORMAL_SCHED_TESTS  := $(FORMAL_SCHED_SRC)/sva_tests.txt

# Scheduler testbenches that carry the concurrent form of the proven properties
FORMAL_SCHED_SVA    := crn_sched_pick_tb:crn_sched_queue_props_sva \
                       crn_sched_tb:crn_sched_bank_table_props_sva

.PHONY: formal-sched formal-sched-proofs formal-sched-sva $(FORMAL_SCHED_PROOFS:%=formal-sched-%)

formal-sched: formal-sched-proofs formal-sched-sva

# Same rules as the engine's proofs: every task must end in PASS, with the
# processor-time limit of FORMAL_TIMEOUT on every process.
formal-sched-proofs:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_SCHED_PROOFS:%=formal-sched-%) || status=1; \
	printf '%-40s %-8s %-8s\n' task status seconds; \
	for proof in $(FORMAL_SCHED_PROOFS); do \
	  for dir in $(FORMAL_SCHED_DIR)/$$proof/task_*; do \
	    task=$$proof:$${dir##*/task_}; \
	    result=$$(cat "$$dir/status" 2>/dev/null | cut -d' ' -f1); \
	    seconds=$$(sed -n 's/.*Elapsed clock time .*(\([0-9]*\)).*/\1/p' "$$dir/logfile.txt" 2>/dev/null | tail -n 1); \
	    [[ $$result == PASS ]] || status=1; \
	    printf '%-40s %-8s %-8s\n' "$$task" "$${result:-NONE}" "$${seconds:--}"; \
	  done; \
	done; \
	[[ $$status == 0 ]] || { echo "formal-sched: a proof did not pass"; exit 1; }; \
	echo "formal-sched: every proof passed"

$(FORMAL_SCHED_PROOFS:%=formal-sched-%): formal-sched-%:
	@rm -rf $(FORMAL_SCHED_DIR)/$*
	@mkdir -p $(FORMAL_SCHED_DIR)/$*
	@echo "formal-sched $*: sby, log in $(FORMAL_SCHED_DIR)/$*.log"
	+@cd $(FORMAL_SCHED_SRC) && TMPDIR=/tmp timeout $$(($(FORMAL_TIMEOUT) * 4)) bash -c \
	  'ulimit -c 0 && ulimit -S -t $(FORMAL_TIMEOUT) && ulimit -H -t $$(($(FORMAL_TIMEOUT) + 10)) && exec "$$@"' \
	  sby sby -f -j $(FORMAL_JOBS) --prefix $(CURDIR)/$(FORMAL_SCHED_DIR)/$*/task $*.sby \
	  > $(CURDIR)/$(FORMAL_SCHED_DIR)/$*.log 2>&1 \
	  || { grep -E 'DONE|failed|Unreached|ERROR' $(CURDIR)/$(FORMAL_SCHED_DIR)/$*.log | tail -n 20; \
	       echo "formal-sched $*: sby failed or timed out"; exit 1; }

# The checkers are added to copies of the testbench file lists. The top
# testbench's Verilator control file is left out, because only Verilator
# reads it.
formal-sched-sva:
	@rm -rf $(FORMAL_SCHED_DIR)/sim
	@mkdir -p $(FORMAL_SCHED_DIR)/sim/unit
	@for pair in $(FORMAL_SCHED_SVA); do \
	  list=$(FORMAL_SCHED_DIR)/sim/unit/$${pair%%:*}.f; \
	  [[ -f $$list ]] || grep -v '\.vlt$$' dv/sched/$${pair%%:*}.f > $$list; \
	  echo $(FORMAL_SCHED_SRC)/$${pair#*:}.sv >> $$list; \
	done
	TEST_OUT=$(FORMAL_SCHED_DIR)/sim/out $(MAKE) --no-print-directory test-sim \
	  TEST_LIST=$(FORMAL_SCHED_TESTS) UNIT_DIR=$(FORMAL_SCHED_DIR)/sim/unit \
	  KNOWN_ISSUES=$(FORMAL_SCHED_DIR)/sim/no_known_issues
