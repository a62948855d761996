#!/usr/bin/env bash
# Apply each planted fault of the table to a copy of the tree and run its tests.
# Usage: dv/mutants/run.sh [--top] [ID ...]   (no IDs: every row; JOBS rows at a time)
#        dv/mutants/run.sh [--top] --one ID   (one row, verdict on stdout)
#        dv/mutants/run.sh [--top] --summary ID ...   (verdicts written by --one)
#        dv/mutants/run.sh --ids [long|short]   (rows, long ones first)
#        dv/mutants/run.sh --prove ID   (equivalence proof of a waived row)
# --top runs the top-level tests of the last column in place of the unit tests.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/table.tsv
base=build/mutants
suite=unit
work=$base
if [ "${1:-}" = --top ]; then
  suite=top
  work=$base/top
  shift
fi

run_one() {
  local id=$1 file line kind old new tests top copy current verdict detail result test
  IFS=$'\t' read -r _ file line kind old new tests top < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ "$suite" = top ]; then
    tests=$top
    if [ "$tests" = - ]; then
      echo "$id NO-TOP no top-level test reaches $file"
      return
    fi
  fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  current=$(sed -n "${line}p" "$copy/$file" | sed 's://.*$::; s/^[[:space:]]*//; s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id GONE $file:$line no longer reads as drawn"
    return
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  verdict=SURVIVED
  detail=""
  for test in $tests; do
    make -C "$copy" --no-print-directory test T="$test" >"$copy/make.log" 2>&1
    # A test that left no result did not run, which kills nothing.
    result=$(head -n 1 "$copy/build/test/$test/result" 2>/dev/null || echo "NO-RESULT")
    case "$result" in
      PASS) ;;
      NO-RESULT) verdict=NOT-RUN; detail="no result from $test, see $copy/make.log"; break ;;
      "FAIL build error"*) verdict=NOT-BUILT; detail="build error in $test"; break ;;
      "FAIL timed out"*) verdict=TIMEOUT; detail="wall-clock time-out in $test"; break ;;
      FAIL*) verdict=KILLED; detail="by $test"; break ;;
    esac
  done
  echo "$id $verdict $detail ($file:$line)"
  # the log of the test that failed outlives the build
  [ "$verdict" = KILLED ] && cp "$copy/build/test/$test/run.log" "$copy/kill.log"
  rm -rf "$copy/build"
}

# The proof named in waived.tsv runs in a copy of the tree whose formal
# directory holds the planted copy of the row's file, its module renamed with
# the suffix _planted, beside the original.
run_proof() {
  local id=$1 file line old new proof copy current module log
  IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  proof=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' dv/mutants/waived.tsv)
  if [ -z "$proof" ]; then
    echo "$id NOT-PROVEN no proof in dv/mutants/waived.tsv"
    return
  fi
  copy=$base/proof/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  current=$(sed -n "${line}p" "$copy/$file" | sed 's://.*$::; s/^[[:space:]]*//; s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id GONE $file:$line no longer reads as drawn"
    return
  fi
  module=$(basename "$file" .v)
  python3 - "$copy/$file" "$line" "$old" "$new" "$module" "$copy/formal/${module}_planted.v" <<'PY'
import re, sys
path, line, old, new, module, target = sys.argv[1:7]
lines = open(path).read().split("\n")
lines[int(line) - 1] = lines[int(line) - 1].replace(old, new, 1)
text = re.sub(rf"^module {module}\b", f"module {module}_planted", "\n".join(lines), count=1, flags=re.M)
open(target, "w").write(text)
PY
  log=$copy/proof.log
  if (cd "$copy/formal" && timeout 900 sby -f "$(basename "$proof")") >"$log" 2>&1; then
    echo "$id PROVEN equivalent by $proof"
  else
    echo "$id NOT-PROVEN by $proof, see $log"
  fi
}

# Rows whose tests include a top-level test build the whole block. They are
# the long rows and are listed first, so that a parallel run does not end on
# them.
row_ids() {
  local long='$1 !~ /^#/ && $1 != "" && $7 ~ /(^| )(top|system)_/ {print $1}'
  local short='$1 !~ /^#/ && $1 != "" && $7 !~ /(^| )(top|system)_/ {print $1}'
  [ "${1:-long}" = long ] && awk -F'\t' "$long" "$table"
  [ "${1:-short}" = short ] && awk -F'\t' "$short" "$table"
  return 0
}

# verdicts of the given rows, from the files written by --one
summarize() {
  local id
  for id in "$@"; do
    if [ -s "$work/$id.verdict" ]; then
      cat "$work/$id.verdict"
    else
      echo "$id NO-RESULT"
    fi
  done | sort -V | tee "$work/summary.txt"
}

# Each suite's kill rate over the given rows that it ran. A row that is
# waived counts as not killed.
kill_rate() {
  local name=$1 dir=$2 id rows=0 killed=0 absent=0 unreached=0 verdict
  shift 2
  for id in "$@"; do
    verdict=$(awk 'NR == 1 {print $2}' "$dir/$id.verdict" 2>/dev/null)
    case "$verdict" in
      "") absent=$((absent + 1)) ;;
      NO-TOP) unreached=$((unreached + 1)) ;;
      *)
        rows=$((rows + 1))
        [ "$verdict" = KILLED ] && killed=$((killed + 1))
        ;;
    esac
  done
  if [ "$rows" -eq 0 ]; then
    echo "$name: no row run"
  else
    echo "$name: $killed of $rows rows killed ($((1000 * killed / rows / 10)).$((1000 * killed / rows % 10))%)," \
      "$absent not run, $unreached not reached"
  fi
}

case "${1:-}" in
  --one)
    run_one "$2"
    exit 0
    ;;
  --ids)
    row_ids "${2:-}"
    exit 0
    ;;
  --prove)
    run_proof "$2"
    exit 0
    ;;
  --waived)
    awk -F'\t' '$1 !~ /^#/ && $1 != "" {print $1}' dv/mutants/waived.tsv
    exit 0
    ;;
esac

mkdir -p "$work"
if [ "${1:-}" = --summary ]; then
  shift
  ids=("$@")
else
  if [ "$#" -gt 0 ]; then
    ids=("$@")
  else
    mapfile -t ids < <(row_ids)
  fi
  for id in "${ids[@]}"; do rm -f "$work/$id.verdict"; done
  flag=
  [ "$suite" = top ] && flag=--top
  printf '%s\n' "${ids[@]}" | xargs -P "${JOBS:-4}" -I{} sh -c "\"$0\" $flag --one {} >\"$work/{}.verdict\""
fi
summarize "${ids[@]}"
waived=$(awk -F'\t' '$1 !~ /^#/ && $1 != "" {print $1}' dv/mutants/waived.tsv)
killed=$(grep -c ' KILLED ' "$work/summary.txt")
excused=0
other=0
while read -r id verdict _; do
  [ "$verdict" = KILLED ] && continue
  # A waiver holds while its proof, where one ran, holds.
  if [ "$verdict" = SURVIVED ] && grep -qx "$id" <<<"$waived" &&
    ! grep -qv ' PROVEN ' "$base/proof/$id.verdict" 2>/dev/null; then
    excused=$((excused + 1))
    if [ -s "$base/proof/$id.verdict" ]; then
      echo "$id waived, $(cut -d' ' -f2- "$base/proof/$id.verdict")"
    else
      echo "$id waived as equivalent, proof not run, see dv/mutants/waived.tsv"
    fi
  else
    other=$((other + 1))
  fi
done <"$work/summary.txt"
echo "mutants ($suite tests): $killed killed, $excused waived, $other not killed"
kill_rate "kill rate, unit tests" "$base" "${ids[@]}"
kill_rate "kill rate, top-level suite" "$base/top" "${ids[@]}"
# A row that no top-level test reaches or that the top-level suite does not
# kill is reported, not failed: the suite is measured, not gated.
if [ "$suite" = top ]; then
  ! grep -qE ' (GONE|NOT-RUN|NOT-BUILT|NO-RESULT)( |$)' "$work/summary.txt"
else
  [ "$other" -eq 0 ]
fi
