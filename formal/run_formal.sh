#!/usr/bin/env bash
# Runs each named proof with SymbiYosys and prints one line per proof
build=$1
shift
timeout_s=${FORMAL_TIMEOUT:-600}

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla python3; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: FAIL, $tool is not on PATH"
    exit 1
  fi
done

for profile in small narrow decoder replay_narrow nak_scan; do
  mkdir -p "$build/$profile"
  python3 formal/small_defs.py $profile rtl/include/gfl_defs.vh "$build/$profile/gfl_defs.vh" || exit 1
done
export FORMAL_DEFS=$build

# ENGINE AND DEPTH FROM THE .sby FILE
describe() {
  awk '
    /^\[/ { section = $0; next }
    section == "[options]" && $1 == "mode" { mode = $2 }
    section == "[options]" && $1 == "depth" { depth = $2 }
    section == "[engines]" && NF > 0 { engine = $0 }
    END {
      if (mode == "prove" && engine ~ /^abc pdr/) how = "unbounded (pdr)";
      else if (mode == "prove") how = "unbounded (k-induction, k=" (depth == "" ? 20 : depth) ")";
      else how = "bounded, depth " (depth == "" ? 20 : depth);
      printf "%s|%s\n", engine, how
    }' "$1"
}

# Proofs listed here fail as the README's known issues say and don't fail the run
known=formal/known_failures.txt

status=0
for name in "$@"; do
  sby_file=formal/$name.sby
  if [ ! -f "$sby_file" ]; then
    echo "formal: $name FAIL, $sby_file is missing"
    status=1
    continue
  fi
  IFS='|' read -r engine how < <(describe "$sby_file")
  start=$(date +%s)
  timeout "$timeout_s" sby -f -d "$build/$name" "$sby_file" >"$build/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  listed=0
  grep -qx "$name" "$known" 2>/dev/null && listed=1
  if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$build/$name.log"; then
    result=pass
    [ $listed -eq 1 ] && echo "formal: $name passes but is listed in $known, take it off the list"
  elif [ $rc -eq 124 ]; then
    result="FAIL (no result in $timeout_s s)"
    [ $listed -eq 1 ] && result="$result, known issue" || status=1
  else
    verdict=$(grep -o 'DONE ([A-Z]*' "$build/$name.log" | tail -1 | sed 's/DONE (//')
    result="FAIL (${verdict:-no verdict}, see $build/$name.log)"
    [ $listed -eq 1 ] && result="$result, known issue" || status=1
  fi
  printf 'formal: %-14s %-5s %-16s %-32s %4d s\n' "$name" "$result" "$engine" "$how" "$seconds"
done
exit $status
