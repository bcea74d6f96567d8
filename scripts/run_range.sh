#!/usr/bin/env bash
# Runs every row of the range table on one top-level build, JOBS at a time,
# and prints one line per configuration and loop
table=$1
tb=$2
shift 2
export RANGE_ARGS="$*"
dir=${BUILD:-build}/range
mkdir -p "$dir"
rm -f "$dir"/*.log

select=${RANGE_SELECT:-.*}
grep -v '^#' "$table" | grep -E "^($select) " | xargs -P "${JOBS:-2}" -L 1 sh -c \
  'timeout "${TEST_TIMEOUT:-5400}" "$0" $RANGE_ARGS +test=top_range +lanes=$2 +nrz=$3 +skew=$4 +loops=$5 \
     "+verilator+coverage+file+'"$dir"'/$1.dat" >"'"$dir"'/$1.log" 2>&1; echo "done $1"' "$tb"

misses=0
failed=0
while read -r name lanes nrz skew loops; do
  case "$name" in '#'* | '') continue ;; esac
  echo "$name " | grep -qE "^($select) " || continue
  log=$dir/$name.log
  for loop in ${loops//,/ }; do
    line=$(grep "^RANGE .* loop $loop " "$log" 2>/dev/null)
    if [ -z "$line" ]; then
      echo "$name loop $loop: no result"
      misses=$((misses + 1))
    else
      echo "$name ${line#RANGE }"
      case "$line" in *": pass") ;; *) misses=$((misses + 1)) ;; esac
    fi
  done
  if ! grep -q "^TEST PASSED" "$log" 2>/dev/null; then
    echo "$name: run failed: $(grep -m1 -E '^(TEST FAILED|ERROR|%Error|.*Assertion failed)' "$log" 2>/dev/null)"
    failed=$((failed + 1))
  fi
done <"$table"
echo "range: $misses points missed or without a result, $failed runs failed"
[ "$misses" -eq 0 ] && [ "$failed" -eq 0 ]
