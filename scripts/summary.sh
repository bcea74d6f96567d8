#!/usr/bin/env bash
# Counts test results; a test with no result did not run and counts as failed
results=$1
shift
known=dv/known_failures.txt
passed=0
failed=0
expected=0
for t in "$@"; do
  r=$(cat "$results/$t" 2>/dev/null || echo MISSING)
  if [ "$r" = PASS ]; then
    passed=$((passed + 1))
  elif grep -qx "$t" "$known" 2>/dev/null; then
    echo "known issue: $t ($r), listed in the README"
    expected=$((expected + 1))
  else
    echo "FAILED: $t ($r)"
    failed=$((failed + 1))
  fi
done
echo "known issues that failed as listed: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
