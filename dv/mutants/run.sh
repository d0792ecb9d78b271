#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [ID...]
# Each row of table.tsv is applied to its own copy of rtl/ and dv/ under
# build/mutants/ID and run against the test the row names. A mutant is killed
# when that test fails on a check, an assertion or the cycle watchdog. A build
# error or a wall-clock time-out is reported and is no kill.

set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/table.tsv
out=build/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"

ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(awk -F'\t' 'NR > 1 { print $1 }' "$table")
fi

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
run_one() {
  local id=$1
  local row file line op old new test dir result reason
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ file line op old new test <<< "$row"
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv sw "$dir/"

  # The line may have moved since the draw: find its text once in the file
  if [[ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]]; then
    line=$(grep -nxF -- "$old" "$dir/$file" | cut -d: -f1)
    if [[ $(wc -w <<< "$line") -ne 1 ]]; then
      printf '%s\tGONE\tline not found once in %s\n' "$id" "$file" > "$dir/result"
      return
    fi
  fi
  OLD="$old" NEW="$new" perl -i -pe 'if ($. == '"$line"') { $_ = "$ENV{NEW}\n" }' "$dir/$file"

  printf '%s\n' "$test" > "$dir/list.txt"
  (cd "$dir" && JOBS=1 TEST_LIST=list.txt KNOWN_ISSUES=/dev/null TEST_OUT=build/run \
    TEST_TIMEOUT=${MUTANT_TIMEOUT:-600} dv/run_tests.sh verilator > run.log 2>&1)

  reason=$(grep -E '^(FAIL|PASS) ' "$dir/run.log" | head -1)
  if grep -q '^BUILD FAILED' "$dir/run.log"; then
    result=NOBUILD
  elif grep -qE 'timed out after' "$dir/run.log"; then
    result=TIMEOUT
  elif grep -qE '^0 passed, 1 failed' "$dir/run.log"; then
    result=KILLED
  elif grep -qE '^1 passed, 0 failed' "$dir/run.log"; then
    result=SURVIVED
  else
    result=UNREAD
  fi
  printf '%s\t%s\t%s\n' "$id" "$result" "$reason" > "$dir/result"
}

export -f run_one
export table out root
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
killed=0
other=0
: > "$out/results.tsv"
for id in "${ids[@]}"; do
  if [[ -f $out/$id/result ]]; then
    cat "$out/$id/result" >> "$out/results.tsv"
  else
    printf '%s\tUNREAD\tno result\n' "$id" >> "$out/results.tsv"
  fi
done
column -t -s $'\t' "$out/results.tsv"
killed=$(awk -F'\t' '$2 == "KILLED"' "$out/results.tsv" | wc -l)
other=$(awk -F'\t' '$2 != "KILLED"' "$out/results.tsv" | wc -l)
echo "mutants: $killed killed, $other not killed"
