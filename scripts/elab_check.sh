#!/usr/bin/env bash
# Confirms that the Yosys elaboration ran its checks and found no problem
log=$1
if ! grep -q "Found and reported 0 problems" "$log"; then
  echo "elab: FAILED, see $log"
  exit 1
fi
echo "elab: no latch, combinational loop, undriven or multiply driven net"
