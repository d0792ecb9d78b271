#!/usr/bin/env bash
# =============================================================================
# test_for.sh : the test that a mutant of an RTL file runs against
# =============================================================================

case $(basename "$1" .sv) in
  crn_act_account)                     echo "unit:crn_account_tb account_random 1" ;;
  crn_credit_timer | crn_refresh_seq)  echo "unit:crn_refresh_tb refresh_random 1" ;;
  crn_regs)                            echo "unit:crn_regs_header_tb regs_header 1" ;;
  crn_cmd_arbiter)                     echo "unit:crn_arbiter_tb arbiter_random 1" ;;
  crn_bank_guard)                      echo "unit:crn_guard_tb guard_random 1" ;;
  crn_hot_row_tracker | crn_trk_pipe | crn_vrr_gen | crn_ram_1r1w)
                                       echo "unit:crn_tracker_tb random 1" ;;
  *)                                   echo "base deadline_ab 1" ;;
esac
