#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build the testbenches and run the test list
# =============================================================================

set -uo pipefail

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
SELF=$(realpath "${BASH_SOURCE[0]}")
ROOT=$(dirname "$(dirname "$SELF")")
cd "$ROOT"

BASE_F=${BASE_F:-rtl/base.f}
TRACKER_F=${TRACKER_F:-rtl/tracker.f}
TRACKER_TB_F=${TRACKER_TB_F-dv/tb/tracker.f}
TB_F=${TB_F:-dv/tb.f}
UNIT_DIR=${UNIT_DIR:-dv/unit}
TEST_LIST=${TEST_LIST:-dv/tests/list.txt}
# A known-issue line is "build test seed | expected failure | reason". The
# expected failure is an extended regular expression that must match the
# whole failure text of the run, as the result table prints it. Any other
# failure of that run counts as a failure.
KNOWN_ISSUES=${KNOWN_ISSUES:-dv/tests/known_issues.txt}
LINT_WAIVERS=${LINT_WAIVERS:-rtl/lint_waivers.vlt}
TB_CONTROLS=${TB_CONTROLS:-dv/tb/crn_tb.vlt}
TB_MAKE=${TB_MAKE:-dv/tb/crn_tb_opt.mk}
JOBS=${JOBS:-$(nproc)}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-900}

# A run's limit is processor time, which a machine with fewer cores than jobs
# does not stretch. The wall-clock limit, four times longer, only ends a run
# that waits on nothing.
TEST_TIMEOUT=${TEST_TIMEOUT:-600}
TEST_WALL_LIMIT=$((TEST_TIMEOUT * 4))
TB_TOP=crn_tb

# COVERAGE=1 builds with line, branch and cover-point coverage, and each run
# writes its own data file next to its log
COVERAGE=${COVERAGE:-0}
COVERAGE_CONTROLS=${COVERAGE_CONTROLS:-dv/coverage/coverage.vlt}
COVERAGE_FLAGS=()
[[ $COVERAGE == 1 ]] && COVERAGE_FLAGS=(--coverage-line --coverage-user "$COVERAGE_CONTROLS")

# One compiler cache for every build of a run, the mutant copies included. It
# keeps each object under a hash of its preprocessed source and options, so a
# build takes from it every object that an earlier build compiled the same,
# the Verilator run-time library above all.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$ROOT/build/ccache}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

ERROR_PATTERN='^(\[[0-9]+\] )?(%Error|%Fatal|ERROR|FATAL|Error:|Fatal:)'
RESULT_PATTERN='^TEST [^ ]+ (PASSED|FAILED)'

# -----------------------------------------------------------------------------
# Verilator backend
# -----------------------------------------------------------------------------
# Another simulator plugs in as an executable script named on the command
# line in place of "verilator". It is called as "SCRIPT build DIR TOP
# TRACKER_EN FILELIST" (TRACKER_EN is - for a unit testbench) and "SCRIPT run
# DIR TEST SEED", the same as the two functions below.
verilator_build() {
  local dir=$1 top=$2 tracker_en=$3 filelist=$4
  local params=() tb_options=()
  [[ $tracker_en != - ]] && params=(-GTRACKER_EN="$tracker_en")
  # The top-level testbench compiles its test classes apart (crn_tb_opt.mk)
  [[ $top == "$TB_TOP" ]] && tb_options=("$TB_CONTROLS" -MAKEFLAGS "-f $ROOT/$TB_MAKE")
  # A unit testbench's C++ options, if it has any, sit beside its file list
  local unit_make=$UNIT_DIR/$top.mk
  [[ $unit_make == /* ]] || unit_make=$ROOT/$unit_make
  [[ $tracker_en == - && -f $unit_make ]] && tb_options=(-MAKEFLAGS "-f $unit_make")
  verilator --binary --timing --assert \
    --x-assign unique --x-initial unique \
    -j "$JOBS" -Mdir "$dir/obj" -o sim \
    --top-module "$top" "${params[@]}" "${COVERAGE_FLAGS[@]}" \
    "$LINT_WAIVERS" "${tb_options[@]}" -f "$filelist"
}

verilator_run() {
  local dir=$1 test=$2 seed=$3
  local data=()
  [[ $COVERAGE == 1 ]] && data=(+verilator+coverage+file+"$dir/$test.$seed.dat")
  "$dir/obj/sim" +TEST="$test" +SEED="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" "${data[@]}"
}

# Internal entry points used by the parallel workers
case "${1:-}" in
  --verilator)
    shift
    action=$1
    shift
    "verilator_$action" "$@"
    exit $?
    ;;
  --run-one)
    shift
    mode=run_one
    ;;
  "")
    echo "usage: $0 verilator | BACKEND_SCRIPT" >&2
    exit 2
    ;;
  *)
    mode=main
    ;;
esac

# -----------------------------------------------------------------------------
# One test: run, judge, write a result record
# -----------------------------------------------------------------------------
run_one() {
  local out=$1 build=$2 test=$3 seed=$4
  local dir="$out/$(build_dir_name "$build")"
  local log="$dir/$test.$seed.log"
  local record="$dir/$test.$seed.result"
  local status reason rc start end

  if [[ ! -f $dir/build.ok ]]; then
    printf 'FAIL\t%s\tbuild failed, see %s\n' 0 "$dir/build.log" > "$record"
    return 0
  fi

  start=$EPOCHREALTIME
  timeout -k 10 "$TEST_WALL_LIMIT" bash -c \
    'ulimit -c 0 && ulimit -S -t "$0" && ulimit -H -t $(($0 + 10)) && exec "$@"' \
    "$TEST_TIMEOUT" "${BACKEND[@]}" run "$dir" "$test" "$seed" < /dev/null > "$log" 2>&1
  rc=$?
  end=$EPOCHREALTIME

  # A pass needs exit status 0, one result line, which passes this test, and
  # no error line
  local results errors error_count result_count
  results=$(grep -E "$RESULT_PATTERN" "$log")
  errors=$(grep -E "$ERROR_PATTERN" "$log" | head -1)
  error_count=$(grep -cE "$ERROR_PATTERN" "$log")
  result_count=$(grep -cE "$RESULT_PATTERN" "$log")

  status=FAIL
  if [[ $rc -eq 152 ]]; then
    reason="timed out after ${TEST_TIMEOUT} s of processor time"
  elif [[ $rc -eq 124 || $rc -eq 137 ]]; then
    reason="timed out after ${TEST_TIMEOUT} s of processor time or ${TEST_WALL_LIMIT} s"
  elif [[ -n $errors ]]; then
    # The count and the result line tell one error from several
    reason="error: $errors"
    [[ $error_count -gt 1 ]] && reason+="; $error_count error lines"
    [[ -n $results ]] && reason+="; $results"
  elif [[ $result_count -eq 0 ]]; then
    reason="no result line (exit $rc)"
  elif [[ $result_count -gt 1 ]]; then
    reason="$result_count result lines"
  elif [[ $results != "TEST $test PASSED" ]]; then
    reason=$results
    [[ $rc -ne 0 ]] && reason="$results; exit status $rc"
  elif [[ $rc -ne 0 ]]; then
    reason="exit status $rc"
  else
    status=PASS
    reason=
  fi

  printf '%s\t%s\t%s\n' "$status" "$(awk -v a="$start" -v b="$end" 'BEGIN { printf "%.1f", b - a }')" \
    "$(printf '%s' "$reason" | tr '\t\n' '  ' | cut -c1-1000)" > "$record"
}

build_dir_name() {
  echo "${1//:/_}"
}

if [[ $mode == run_one ]]; then
  sim=$1
  shift
  if [[ $sim == verilator ]]; then
    BACKEND=("$SELF" --verilator)
  else
    BACKEND=("$sim")
  fi
  run_one "$@"
  exit 0
fi

# -----------------------------------------------------------------------------
# Main: read the lists
# -----------------------------------------------------------------------------
SIM=$1
if [[ $SIM == verilator ]]; then
  BACKEND=("$SELF" --verilator)
  SIM_NAME=verilator
  command -v verilator > /dev/null || { echo "verilator not found on PATH" >&2; exit 1; }
else
  [[ -x $SIM ]] || { echo "backend $SIM is not an executable script" >&2; exit 1; }
  BACKEND=("$SIM")
  SIM_NAME=$(basename "$SIM" .sh)
fi

OUT=${TEST_OUT:-build/tests/$SIM_NAME}
mkdir -p "$OUT"
exec 9> "$OUT/lock"
flock -n 9 || { echo "another test run is using $OUT" >&2; exit 1; }

list_errors=()
declare -a tests=()
declare -A listed=()
declare -A known=()
declare -A expected=()

list_source=$TEST_LIST
if [[ ! -f $TEST_LIST ]]; then
  list_errors+=("$TEST_LIST not found")
  list_source=/dev/null
fi

line_number=0
while IFS= read -r line || [[ -n $line ]]; do
  line_number=$((line_number + 1))
  [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
  read -r build test seed extra <<< "$line"
  if [[ -n ${extra:-} || -z ${seed:-} ]] \
    || [[ ! $build =~ ^(base|tracker|unit:[A-Za-z_][A-Za-z0-9_]*)$ ]] \
    || [[ ! $test =~ ^[A-Za-z0-9_]+$ ]] || [[ ! $seed =~ ^[1-9][0-9]*$ ]]; then
    list_errors+=("$TEST_LIST:$line_number: cannot read \"$line\"")
    continue
  fi
  # Seed 0 would ask Verilator for a random seed, and the run would not repeat
  key="$build $test $seed"
  if [[ -n ${listed[$key]:-} ]]; then
    list_errors+=("$TEST_LIST:$line_number: \"$key\" listed twice")
    continue
  fi
  listed[$key]=1
  tests+=("$key")
done < "$list_source"

if [[ -f $KNOWN_ISSUES ]]; then
  line_number=0
  while IFS= read -r line || [[ -n $line ]]; do
    line_number=$((line_number + 1))
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    # The pattern may hold " | ", the reason may not
    head=${line%% | *}
    rest=${line#* | }
    pattern=${rest% | *}
    reason=${rest##* | }
    read -r build test seed extra <<< "$head"
    if [[ $head == "$line" || $pattern == "$rest" || -z ${seed:-} || -n ${extra:-} ]] \
      || [[ -z ${pattern//[[:space:]]/} || -z ${reason//[[:space:]]/} ]]; then
      list_errors+=("$KNOWN_ISSUES:$line_number: cannot read \"$line\" (build test seed | expected failure | reason)")
      continue
    fi
    [[ "" =~ $pattern ]]
    if [[ $? -eq 2 ]]; then
      list_errors+=("$KNOWN_ISSUES:$line_number: \"$pattern\" is not an extended regular expression")
      continue
    fi
    key="$build $test $seed"
    if [[ -z ${listed[$key]:-} ]]; then
      list_errors+=("$KNOWN_ISSUES:$line_number: \"$key\" is not in $TEST_LIST")
      continue
    fi
    known[$key]=$reason
    expected[$key]=$pattern
  done < "$KNOWN_ISSUES"
fi

# -----------------------------------------------------------------------------
# Build each testbench once
# -----------------------------------------------------------------------------
declare -A builds=()
for key in "${tests[@]}"; do
  builds[${key%% *}]=1
done

make_filelist() {
  # Joins the lists, drops comments and repeated files, keeps the order
  cat "$@" | sed -e 's#//.*##' -e 's/#.*//' -e 's/[[:space:]]*$//' \
    | awk 'NF && !seen[$0]++'
}

# Builds run one after another, each on JOBS compiler jobs, the top-level
# builds first. Each build's tests join the run queue as soon as that build
# ends, so they run while the next build compiles. Builds side by side, each
# on JOBS jobs, overran their time limit on a loaded machine.
run_build() {
  local build=$1
  local dir="$OUT/$(build_dir_name "$build")"
  local top tracker_en lists=() list key begin
  mkdir -p "$dir"
  rm -f "$dir/build.ok" "$dir"/*.result "$dir"/*.log "$dir"/*.dat
  case $build in
    base)
      top=$TB_TOP tracker_en=0 lists=("$BASE_F" "$TB_F")
      ;;
    tracker)
      # The tracker's own testbench files (macro model, checkers), if any
      top=$TB_TOP tracker_en=1 lists=("$TRACKER_F" "$TB_F")
      if [[ -n $TRACKER_TB_F && -f $TRACKER_TB_F ]]; then
        lists=("$TRACKER_F" "$TRACKER_TB_F" "$TB_F")
      fi
      ;;
    unit:*)
      top=${build#unit:} tracker_en=- lists=("$UNIT_DIR/$top.f")
      ;;
  esac
  (
    begin=$(date +%s)
    missing=
    for list in "${lists[@]}"; do
      [[ -f $list ]] || missing=$list
    done
    if [[ -n $missing ]]; then
      echo "file list $missing not found" > "$dir/build.log"
    else
      make_filelist "${lists[@]}" > "$dir/files.f"
      if timeout -k 10 "$BUILD_TIMEOUT" "${BACKEND[@]}" build "$dir" "$top" "$tracker_en" \
        "$dir/files.f" < /dev/null > "$dir/build.log" 2>&1; then
        touch "$dir/build.ok"
      fi
    fi
    if [[ -f $dir/build.ok ]]; then
      echo "built $build in $(($(date +%s) - begin)) s"
    else
      echo "BUILD FAILED $build after $(($(date +%s) - begin)) s, last lines of $dir/build.log:"
      tail -n 20 "$dir/build.log" | sed 's/^/  | /'
    fi
    for key in "${tests[@]}"; do
      [[ ${key%% *} == "$build" ]] && printf '%s\n' "$key" >&3
    done
  )
}

# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
run_start=$(date +%s)
queue="$OUT/queue"
rm -f "$queue"
mkfifo "$queue"
xargs -r -P "$JOBS" -L 1 "$SELF" --run-one "$SIM" "$OUT" < "$queue" &
runner_pid=$!
exec 3> "$queue"

for build in $(printf '%s\n' "${!builds[@]}" | sort); do
  run_build "$build"
done
exec 3>&-
wait "$runner_pid"
rm -f "$queue"
echo "built ${#builds[@]} testbench(es) and ran ${#tests[@]} test(s) with $SIM_NAME on $JOBS jobs in $(($(date +%s) - run_start)) s"

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
passed=0
failed=0
known_passed=0
known_failed=0
for key in "${tests[@]}"; do
  read -r build test seed <<< "$key"
  record="$OUT/$(build_dir_name "$build")/$test.$seed.result"
  if [[ -f $record ]]; then
    IFS=$'\t' read -r status seconds reason < "$record"
  else
    status=FAIL seconds=0 reason="no result record"
  fi
  label=$status
  if [[ -n ${known[$key]:-} && $status == PASS ]]; then
    label="KNOWN ISSUE (passed)"
    known_passed=$((known_passed + 1))
    reason="known issue: ${known[$key]}"
  elif [[ -n ${known[$key]:-} && $reason =~ ^(${expected[$key]})$ ]]; then
    label="KNOWN ISSUE (failed)"
    known_failed=$((known_failed + 1))
    reason="$reason; known issue: ${known[$key]}"
  elif [[ -n ${known[$key]:-} ]]; then
    failed=$((failed + 1))
    reason="$reason; not the known issue's failure \"${expected[$key]}\""
  elif [[ $status == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-20s %-22s %-28s seed %-6s %7s s  %s\n' \
    "$label" "$build" "$test" "$seed" "$seconds" "$reason"
done

for message in "${list_errors[@]}"; do
  echo "LIST ERROR $message"
  failed=$((failed + 1))
done

if [[ ${#tests[@]} -eq 0 && -f $TEST_LIST ]]; then
  echo "LIST ERROR $TEST_LIST holds no test"
  failed=$((failed + 1))
fi

echo "known issues: $((known_passed + known_failed)) ($known_failed failed as expected, $known_passed passed), not counted below"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
