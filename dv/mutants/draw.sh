#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines and faults into the mutant table
# =============================================================================
# Usage: dv/mutants/draw.sh COUNT SEED FILE...
# Appends COUNT rows to dv/mutants/table.tsv, half on control lines and half
# on datapath lines, never on a line already in the table. MUTANT_TABLE and
# MUTANT_TEST_FOR select another block's table and test map.

set -euo pipefail
cd "$(dirname "$0")/../.."

count=$1
seed=$2
shift 2
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
test_for=${MUTANT_TEST_FOR:-dv/mutants/test_for.sh}

# -----------------------------------------------------------------------------
# Fault operators, in the order they are tried
# -----------------------------------------------------------------------------
# Each operator is "name<TAB>pattern<TAB>replacement" for perl, applied to the
# first match on the line.
operators=$'eq_to_ne\t==\t!=
ne_to_eq\t!=\t==
and_to_or\t&&\t||
or_to_and\t\\|\\|\t&&
ge_to_gt\t >= \t > 
gt_to_ge\t > \t >= 
lt_to_le\t < \t <= 
plus_to_minus\t \\+ \t - 
minus_to_plus\t - \t + 
one_to_zero\t1\x27b1\t1\x27b0
zero_to_one\t1\x27b0\t1\x27b1
ones_to_zeros\t\x271\t\x270
drop_not\t!(?!=)\t'

# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
# Skip comments, declarations, assertions and lines already drawn. A control
# line decides: a condition, a select or a logical operator.
candidates() {
  local kind=$1
  shift
  for file in "$@"; do
    grep -nE "==|!=|&&|\|\||>=| > | < | \+ | - |1'b[01]|'1|!" "$file" \
      | grep -vE "^[0-9]+:\s*(//|localparam|parameter|input|output|logic|typedef|import|assert|cover|assume|\\$)" \
      | grep -vE "for \(" \
      | while IFS=: read -r line text; do
          if [[ $text =~ (if\ \(|\?|&&|\|\||case) ]]; then
            class=control
          else
            class=data
          fi
          if [[ $class == "$kind" ]]; then
            printf '%s\t%s\n' "$file" "$line"
          fi
        done
  done
}

drawn() {
  [[ -f $table ]] && awk -F'\t' 'NR > 1 { print $2 "\t" $3 }' "$table"
}

# A repeatable byte stream for shuf, keyed by the seed
random_bytes() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

pick() {
  local kind=$1 n=$2
  shift 2
  # shuf -n 0 exits unread, which pipefail would take as a failure
  ((n > 0)) || return 0
  candidates "$kind" "$@" | grep -vxF -f <(drawn; echo "-") \
    | shuf -n "$n" --random-source=<(random_bytes)
}

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------
[[ -f $table ]] || printf 'id\tfile\tline\toperator\told\tnew\ttest\n' > "$table"
next_id=$(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
half=$((count / 2))

{ pick control "$half" "$@"; pick data "$((count - half))" "$@"; } |
  while IFS=$'\t' read -r file line; do
    old=$(sed -n "${line}p" "$file")
    row=""
    # Rotate the operator list by row id so that faults vary
    mapfile -t ops <<< "$operators"
    for ((k = 0; k < ${#ops[@]}; k++)); do
      op=${ops[$(((k + next_id) % ${#ops[@]}))]}
      IFS=$'\t' read -r name pattern replacement <<< "$op"
      new=$(P="$pattern" R="$replacement" perl -pe 's/$ENV{P}/$ENV{R}/' <<< "$old")
      if [[ $new != "$old" ]]; then
        row="$name"
        break
      fi
    done
    [[ -z $row ]] && continue
    test=$("$test_for" "$file")
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$row" \
      "$old" "$new" "$test" >> "$table"
    next_id=$((next_id + 1))
  done
