#!/usr/bin/env bash
# Runs one test command, keeps its log and records PASS or FAIL, with its wall
# and CPU time
name=$1
shift
dir=${BUILD:-build}
mkdir -p "$dir/results" "$dir/logs" "$dir/coverage"
log="$dir/logs/$name.log"
coverage="$dir/coverage/$name.dat"
rm -f "$coverage"
times="$dir/logs/$name.time"
TIMEFORMAT='%R %U %S'
if { time timeout "${TEST_TIMEOUT:-3600}" "$@" "+verilator+coverage+file+$coverage" >"$log" 2>&1; } 2>"$times" &&
  grep -q "^TEST PASSED" "$log" && ! grep -q -E "^(TEST FAILED|%Error|%Fatal|.*Assertion failed)" "$log"; then
  result=PASS
else
  result=FAIL
fi
echo "$result" >"$dir/results/$name"
echo "$result $name ($(awk '{printf "%.0f s, cpu %.0f s", $1, $2 + $3}' "$times"))"
if [ "$result" = FAIL ]; then
  tail -n 20 "$log" | sed "s/^/  $name: /"
fi
exit 0
