#!/usr/bin/env bash
# Runs one test command, keeps its log and records PASS or FAIL
name=$1
shift
dir=${BUILD:-build}
mkdir -p "$dir/results" "$dir/logs" "$dir/coverage"
log="$dir/logs/$name.log"
coverage="$dir/coverage/$name.dat"
rm -f "$coverage"
start=$(date +%s)
if timeout "${TEST_TIMEOUT:-3600}" "$@" "+verilator+coverage+file+$coverage" >"$log" 2>&1 && grep -q "^TEST PASSED" "$log" && ! grep -q -E "^(TEST FAILED|%Error|%Fatal|.*Assertion failed)" "$log"; then
  result=PASS
else
  result=FAIL
fi
echo "$result" >"$dir/results/$name"
echo "$result $name ($(($(date +%s) - start)) s)"
if [ "$result" = FAIL ]; then
  tail -n 20 "$log" | sed "s/^/  $name: /"
fi
exit 0
