#!/usr/bin/env bash
# =============================================================================
# poppy_tests.sh : test runner backend for Poppy
# =============================================================================
#
# Called by dv/run_tests.sh as
#   poppy_tests.sh build DIR TOP TRACKER_EN FILELIST
#   poppy_tests.sh run   DIR TEST SEED
# Poppy compiles and runs in one step, so build only checks that the
# testbench elaborates and records the options for the runs.

set -euo pipefail

action=$1
dir=$2

case $action in
  build)
    top=$3
    tracker_en=$4
    filelist=$5
    options=(-f "$filelist" --top "$top")
    [[ $tracker_en != - ]] && options+=(-G "TRACKER_EN=$tracker_en")

    # Random start state for every design module and macro model, the
    # rest of the testbench excluded
    modules=$(awk '/\.s?v$/ && (!/(^|\/)dv\// || /(^|\/)dv\/models\//)' "$filelist" \
      | xargs -r sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_$]*\).*/\1/p' \
      | sort -u)
    [[ -n $modules ]] || { echo "no design module found in $filelist" >&2; exit 1; }
    for module in $modules; do
      options+=(--two-state-module "$module")
    done

    printf '%s\n' "${options[@]}" > "$dir/poppy.args"
    poppy --version
    poppy sim --lint-only --two-state=random:1 "${options[@]}"
    ;;
  run)
    test=$3
    seed=$4
    mapfile -t options < "$dir/poppy.args"
    exec poppy sim "${options[@]}" --seed "$seed" --two-state="random:$seed" \
      +TEST="$test" +SEED="$seed"
    ;;
  *)
    echo "usage: $0 build DIR TOP TRACKER_EN FILELIST | run DIR TEST SEED" >&2
    exit 2
    ;;
esac
