#!/usr/bin/env bash
# Runs the mutant table's rows for the given units; every mutant must be killed
# by its test (a build error is no kill), apart from the waived rows.
set -u
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
work=$(realpath -m "${BUILD:-build}")/mutants
jobs=${JOBS:-2}
mkdir -p "$work"
rm -f "$work"/*.result

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    echo "NOLINE" >"$work/$id.result"
    echo "MUTANT $id: $file:$line no longer holds the table's text"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
lines[number] = lines[number].replace(os.environ["OLD"].strip(), os.environ["NEW"].strip(), 1)
open(path, "w").write("\n".join(lines))
PY
  make -C "$copy" --no-print-directory BUILD="$copy/build" JOBS=1 COVERAGE=0 "$test" >"$work/$id.log" 2>&1
  local result
  result=$(cat "$copy/build/results/$test" 2>/dev/null || echo NORESULT)
  case "$result" in
    FAIL) echo KILLED >"$work/$id.result" ;;
    *) echo "SURVIVED($result)" >"$work/$id.result" ;;
  esac
  echo "$id $(cat "$work/$id.result") by $test"
  rm -rf "$copy"
}
export -f run_one
export work

units=" $* "
tail -n +3 "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  case "$units" in *" $unit "*) printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" ;; esac
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

# SUMMARY
killed=0
failed=0
for result in "$work"/*.result; do
  [ -e "$result" ] || continue
  id=$(basename "$result" .result)
  value=$(cat "$result")
  if [ "$value" = KILLED ]; then
    killed=$((killed + 1))
  elif grep -q "^$id	" "$waived" 2>/dev/null; then
    echo "waived: $id ($value), reason in $waived"
  else
    echo "not killed: $id ($value)"
    failed=$((failed + 1))
  fi
done
echo "mutants: $killed killed, $failed not killed"
[ "$killed" -gt 0 ] && [ "$failed" -eq 0 ]
