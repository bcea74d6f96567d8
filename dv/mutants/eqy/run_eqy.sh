#!/usr/bin/env bash
# Proves waived mutants equivalent to the shipped RTL with eqy, one proof per
# row of the mutant table that has its own dv/mutants/eqy/ID.eqy.
# Usage: run_eqy.sh ID...
set -u
table=dv/mutants/mutants.tsv
here=$(realpath dv/mutants/eqy)
work=$(realpath -m "${BUILD:-build}")/mutants-eqy
mkdir -p "$work"
status=0
if [ $# -eq 0 ]; then
  echo "EQY: no rows to prove"
  exit 1
fi

for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ] || [ ! -f "$here/$id.eqy" ]; then
    echo "EQY $id: no table row or no $id.eqy"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"

  # GOLD AND GATE COPIES
  stage="$work/$id"
  rm -rf "$stage"
  mkdir -p "$stage/gold" "$stage/gate"
  cp -r rtl/include "$stage/include"
  cp rtl/*.v "$stage/gold/"
  cp rtl/*.v "$stage/gate/"
  current=$(sed -n "${line}p" "$file" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    echo "EQY $id: $file:$line no longer holds the table's text"
    status=1
    continue
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$stage/gate/$(basename "$file")" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
lines[number] = lines[number].replace(os.environ["OLD"].strip(), os.environ["NEW"].strip(), 1)
open(path, "w").write("\n".join(lines))
PY
  if cmp -s "$stage/gold/$(basename "$file")" "$stage/gate/$(basename "$file")"; then
    echo "EQY $id: the mutant left $file unchanged"
    status=1
    continue
  fi

  # RESET AT THE START
  # A stub bound into the unit is replaced by a formal module that assumes
  # reset in the first step, because slang has no $initstate.
  unit=$(basename "$file" .v)
  cp "$here"/reset_first_stub.sv "$here"/reset_first.v "$stage/"
  echo "bind $unit gfl_eqy_reset u_reset_first (.rst_n(rst_n));" >"$stage/reset_first_bind.sv"

  # PROOF
  # eqy reads the gold and gate scripts from the folder it is started in.
  start=$(date +%s)
  (cd "$stage" && eqy -f -j "${JOBS:-4}" -d run "$here/$id.eqy") >"$stage/eqy.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$stage/eqy.log"; then
    echo "EQY $id: PROVED in ${seconds} s"
  else
    echo "EQY $id: NOT PROVED (exit $rc) in ${seconds} s, see $stage/eqy.log"
    grep -E "Could not prove|ERROR|Error" "$stage/eqy.log" | head -5
    status=1
  fi
done
exit $status
