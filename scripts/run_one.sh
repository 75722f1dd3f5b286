#!/usr/bin/env bash
# Run one test: <binary> TAB <log> TAB <test|known> TAB <name and plusargs>
# A known failure prints KNOWN-FAIL while it fails, and FAIL once it passes, so its mark is removed
set -u
IFS=$'\t' read -r binary log mark line <<<"$1"
name=${line%% *}
args=${line#"$name"}
timeout_s=${STG_TEST_TIMEOUT:-3600}
# A list line may cap its own wall time with +wall_limit=<seconds>
if [[ $args =~ \+wall_limit=([0-9]+) ]]; then
  timeout_s=${BASH_REMATCH[1]}
fi
start=$(date +%s)
# shellcheck disable=SC2086
timeout "$timeout_s" "$binary" +verilator+rand+reset+2 $args >"$log" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))
if [ $rc -eq 0 ] && tail -n 5 "$log" | grep -q "TEST PASSED" &&
    ! grep -q "%Error\|Assertion failed\|assertion .* failed" "$log"; then
  if [ "$mark" = known ]; then
    echo "FAIL $name (${secs}s): marked known: in its test list but passes now, remove the mark"
  else
    echo "PASS $name (${secs}s)"
  fi
else
  [ $rc -eq 124 ] && echo "time-out after ${timeout_s}s" >>"$log"
  if [ "$mark" = known ]; then
    echo "KNOWN-FAIL $name (${secs}s, exit $rc), log $log"
  else
    echo "FAIL $name (${secs}s, exit $rc), log $log"
    tail -n 15 "$log" | sed 's/^/    /'
  fi
fi
