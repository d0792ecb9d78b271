#!/usr/bin/env bash
# =============================================================================
# test_for.sh : the test that a scheduler mutant runs against
# =============================================================================

case $(basename "$1" .sv) in
  crn_sched_regs | crn_sched_events)               echo "unit:crn_sched_regs_header_tb sched_regs_header 1" ;;
  crn_sched_queue | crn_sched_hazard | crn_sched_pick) echo "unit:crn_sched_pick_tb rand_maint 1" ;;
  *)                                               echo "unit:crn_sched_tb rand_maint 1" ;;
esac
