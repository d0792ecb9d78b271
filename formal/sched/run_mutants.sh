#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : planted faults against the scheduler proofs and checkers
# =============================================================================
#
# Usage: formal/sched/run_mutants.sh [ID...]
# Each row of mutants.tsv is applied to a copy of rtl/sched, then the proof
# of its unit and the simulator test of its row run on that copy. Results go
# to build/formal/sched_mutants/results.tsv. Not part of make formal.
# SIM_TEST replaces the test of every selected row, and PROOF=0 leaves the
# proofs out.

set -uo pipefail

SELF=$(realpath "${BASH_SOURCE[0]}")
ROOT=$(dirname "$(dirname "$(dirname "$SELF")")")
cd "$ROOT"

TABLE=formal/sched/mutants.tsv
OUT=${MUTANT_OUT:-build/formal/sched_mutants}
PROOF_TIMEOUT=${PROOF_TIMEOUT:-600}
TARGET_DEPTH=${TARGET_DEPTH:-12}
SIM_TEST=${SIM_TEST:-}
PROOF=${PROOF:-1}
JOBS=${JOBS:-3}

mkdir -p "$OUT"
results=$OUT/results.tsv

# Proof of the unit on the copy, then the row's property alone in a bounded
# run with every other assertion removed, for a counterexample to it
run_proofs() {
  (cd "$dir" && TMPDIR=/tmp timeout "$PROOF_TIMEOUT" sby -f --prefix "$dir/sby" "$proof.sby" "$task" \
    > "$dir/sby.log" 2>&1)
  status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir/sby.log" | tail -n 1)
  failed=$(sed -n 's/.*failed assertion crn_sched_[a-z_]*_formal\.\([^ ]*\) at.*/\1/p' "$dir/sby.log" \
    | sed 's/.*\.//' | sort -u | paste -sd, -)
  [[ -n $status ]] || status=TIMEOUT

  local target_step
  sed -e "s/^\(proof: mode\) prove/\1 bmc/; s/^\(proof: depth\) .*/\1 $TARGET_DEPTH/" \
    -e "s/^\(prep -top .*\)/\1\nselect -set keep n:$property n:*.$property\nchformal -assert -remove * @keep %d/" \
    "$dir/$proof.sby" > "$dir/${proof}_target.sby"
  (cd "$dir" && TMPDIR=/tmp timeout "$PROOF_TIMEOUT" sby -f --prefix "$dir/target" "${proof}_target.sby" \
    "$task" > "$dir/target.log" 2>&1)
  target=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir/target.log" | tail -n 1)
  target_step=$(sed -n 's/.*failed assertion .* step \([0-9]*\).*/\1/p' "$dir/target.log" | head -n 1)
  [[ -n $target ]] || target=TIMEOUT
  [[ -z $target_step ]] || target="$target at step $target_step"
}

# -----------------------------------------------------------------------------
# One fault
# -----------------------------------------------------------------------------
run_one() {
  local id=$1 property=$2 file=$3 old=$4 new=$5 test=$6
  local dir=$ROOT/$OUT/$id
  rm -rf "$dir"
  mkdir -p "$dir/rtl"
  cp rtl/sched/*.sv "$dir/rtl/"

  # Exactly one occurrence, or the row is void
  if ! OLD=$old NEW=$new python3 - "$dir/rtl/$file" << 'EOF'; then
import os, sys
path = sys.argv[1]
text = open(path).read()
old, new = os.environ["OLD"], os.environ["NEW"]
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
EOF
    printf '%s\t%s\t%s\t%s\n' "$id" "$property" "not applied" "-" > "$dir/result"
    return
  fi

  # The queue proof for queue and hazard faults, the bank 0 task of the bank
  # table proof for the others
  local proof task status=- failed=- target=-
  case $file in
    crn_sched_bank_table.sv) proof=crn_sched_bank_table task=bank000 ;;
    *) proof=crn_sched_queue task=proof ;;
  esac
  sed "s#\.\./\.\./rtl/sched/#$dir/rtl/#; s#^\(crn_sched_[a-z_]*_formal\.sv\)#$ROOT/formal/sched/\1#" \
    "formal/sched/$proof.sby" > "$dir/$proof.sby"
  if [[ $PROOF == 1 ]]; then
    run_proofs
  fi
  [[ -z $SIM_TEST ]] || test=$SIM_TEST

  # Simulator run on the copy with the checker bound
  local build=${test%% *} tb list
  tb=${build#unit:}
  mkdir -p "$dir/unit"
  list=$dir/unit/$tb.f
  grep -v '\.vlt$' "dv/sched/$tb.f" | sed "s#^rtl/sched/#$dir/rtl/#" > "$list"
  case $tb in
    crn_sched_pick_tb) echo formal/sched/crn_sched_queue_props_sva.sv >> "$list" ;;
    *) echo formal/sched/crn_sched_bank_table_props_sva.sv >> "$list" ;;
  esac
  echo "$test" > "$dir/tests.txt"
  TEST_OUT=$dir/sim make --no-print-directory test-sim TEST_LIST="$dir/tests.txt" \
    UNIT_DIR="$dir/unit" KNOWN_ISSUES="$dir/no_known_issues" JOBS=1 > "$dir/sim.log" 2>&1
  local fired
  fired=$(grep -rhoE 'props_sva\.g_queue\[[01]\]\.(g_entry\[[0-9]+\]\.)?p_[a-z_]+|props_sva\.p_[a-z_]+' \
    "$dir/sim" "$dir/sim.log" 2>/dev/null | sed 's/.*\.//' | sort -u | paste -sd, -)
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$property" "$status" "${failed:--}" "$target" \
    "${fired:--}" "$test" > "$dir/result"
}

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------

selected=("$@")
running=0
while IFS=$'\t' read -r id property file old new test; do
  [[ $id == \#* || -z $id ]] && continue
  if ((${#selected[@]})) && [[ ! " ${selected[*]} " == *" $id "* ]]; then
    continue
  fi
  run_one "$id" "$property" "$file" "$old" "$new" "$test" &
  running=$((running + 1))
  if ((running >= JOBS)); then
    wait -n
    running=$((running - 1))
  fi
done < "$TABLE"
wait

printf 'id\tproperty\tproof\tproof failed\tproperty alone\tchecker failed\ttest\n' > "$results"
cat "$OUT"/*/result >> "$results" 2>/dev/null
column -t -s $'\t' "$results"
