#!/usr/bin/env bash
# Run one test: <binary> TAB <log> TAB <name and plusargs>
set -u
IFS=$'\t' read -r binary log line <<<"$1"
name=${line%% *}
args=${line#"$name"}
timeout_s=${STG_TEST_TIMEOUT:-3600}
start=$(date +%s)
# shellcheck disable=SC2086
timeout "$timeout_s" "$binary" +verilator+rand+reset+2 $args >"$log" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))
if [ $rc -eq 0 ] && tail -n 5 "$log" | grep -q "TEST PASSED" &&
    ! grep -q "%Error\|Assertion failed\|assertion .* failed" "$log"; then
  echo "PASS $name (${secs}s)"
else
  [ $rc -eq 124 ] && echo "time-out after ${timeout_s}s" >>"$log"
  echo "FAIL $name (${secs}s, exit $rc), log $log"
  tail -n 15 "$log" | sed 's/^/    /'
fi
