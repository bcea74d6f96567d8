#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its test; a mutant must be killed
set -u
table=dv/mutants/mutants.tsv
units=" $* "
root=$(pwd)
work=${BUILD:-build}/mutants
mkdir -p "$work"
killed=0
survived=0
tail -n +3 "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  case "$units" in *" $unit "*) ;; *) continue ;; esac
  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    echo "MUTANT $id: line $file:$line no longer matches the table"
    echo "FAIL" >"$work/$id.result"
    continue
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
lines[number] = lines[number].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(path, "w").write("\n".join(lines))
PY
  make -C "$copy" --no-print-directory BUILD="$root/$copy/build" "$test" >"$work/$id.log" 2>&1
  result=$(cat "$copy/build/results/$test" 2>/dev/null || echo NORESULT)
  if [ "$result" = FAIL ]; then
    echo "KILLED $id ($unit, $test)"
    echo "KILLED" >"$work/$id.result"
  else
    echo "SURVIVED $id ($unit, $test: $result)"
    echo "SURVIVED" >"$work/$id.result"
  fi
done
