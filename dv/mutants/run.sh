#!/usr/bin/env bash
# Apply each planted fault of the table to a copy of the tree and run its tests.
# Usage: dv/mutants/run.sh [ID ...]   (no IDs: every row; JOBS rows at a time)
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/table.tsv
work=build/mutants

run_one() {
  local id=$1 file line kind old new tests copy current verdict detail result test
  IFS=$'\t' read -r _ file line kind old new tests < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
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
    result=$(head -n 1 "$copy/build/test/$test/result" 2>/dev/null || echo "FAIL no result")
    case "$result" in
      PASS) ;;
      "FAIL build error"*) verdict=NOT-BUILT; detail="build error in $test"; break ;;
      "FAIL timed out"*) verdict=TIMEOUT; detail="wall-clock time-out in $test"; break ;;
      FAIL*) verdict=KILLED; detail="by $test"; break ;;
    esac
  done
  echo "$id $verdict $detail ($file:$line)"
  rm -rf "$copy/build"
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
fi

mkdir -p "$work"
if [ "$#" -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(awk -F'\t' '$1 !~ /^#/ && $1 != "" {print $1}' "$table")
fi
printf '%s\n' "${ids[@]}" | xargs -P "${JOBS:-4}" -n 1 "$0" --one | sort | tee "$work/summary.txt"
waived=$(awk -F'\t' '$1 !~ /^#/ && $1 != "" {print $1}' dv/mutants/waived.tsv)
killed=$(grep -c ' KILLED ' "$work/summary.txt")
excused=0
other=0
while read -r id verdict _; do
  [ "$verdict" = KILLED ] && continue
  if [ "$verdict" = SURVIVED ] && grep -qx "$id" <<<"$waived"; then
    excused=$((excused + 1))
    echo "$id waived as equivalent, see dv/mutants/waived.tsv"
  else
    other=$((other + 1))
  fi
done <"$work/summary.txt"
echo "mutants: $killed killed, $excused waived, $other not killed"
[ "$other" -eq 0 ]
