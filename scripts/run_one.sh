#!/usr/bin/env bash
# Run one test: [<expected seconds> TAB] <binary> TAB <log> TAB <test|known> TAB <name and plusargs>
# A known failure prints KNOWN-FAIL while it fails, and FAIL once it passes, so its mark is removed
set -u
# shellcheck source=scripts/child_cpu.sh
source "$(dirname "$0")/child_cpu.sh"
if [[ $1 =~ ^[0-9]+$'\t' ]]; then
  IFS=$'\t' read -r expected binary log mark line <<<"$1"
else
  expected=
  IFS=$'\t' read -r binary log mark line <<<"$1"
fi
name=${line%% *}
args=${line#"$name"}

# Allow four times the expected run time plus 20 minutes, and at least an hour, for a loaded or
# slower machine. The testbench's cycle watchdog is the real limit, this one only stops a run
# that hangs.
timeout_s=${STG_TEST_TIMEOUT:-3600}
if [ -z "${STG_TEST_TIMEOUT:-}" ] && [ -n "$expected" ] && [ $((4 * expected + 1200)) -gt 3600 ]; then
  timeout_s=$((4 * expected + 1200))
fi

# A list line may cap its own wall time with +wall_limit=<seconds>
if [[ $args =~ \+wall_limit=([0-9]+) ]]; then
  timeout_s=${BASH_REMATCH[1]}
fi
# A build with coverage (scripts/build_tb.sh, STG_COVERAGE=1) has the folder cov next to the logs,
# and each run writes its own data file there
cov_arg=
covdir=$(dirname "$log")/cov
[ -d "$covdir" ] && cov_arg="+verilator+coverage+file+$covdir/$name.dat"
start=$(date +%s)
# shellcheck disable=SC2086
timeout "$timeout_s" "$binary" +verilator+rand+reset+2 $cov_arg $args >"$log" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))

# Take the processor time of the run from the shell's child times
child_cpu
cpu=$child_cpu_s
if [ $rc -eq 0 ] && tail -n 5 "$log" | grep -q "TEST PASSED" &&
    ! grep -q "%Error\|Assertion failed\|assertion .* failed" "$log"; then
  if [ "$mark" = known ]; then
    echo "FAIL $name (${secs}s, ${cpu}s CPU): marked known: in its test list but passes now, remove the mark"
  else
    echo "PASS $name (${secs}s, ${cpu}s CPU)"
  fi
else
  [ $rc -eq 124 ] && echo "time-out after ${timeout_s}s" >>"$log"
  if [ "$mark" = known ]; then
    echo "KNOWN-FAIL $name (${secs}s, ${cpu}s CPU, exit $rc), log $log"
  else
    echo "FAIL $name (${secs}s, ${cpu}s CPU, exit $rc), log $log"
    tail -n 15 "$log" | sed 's/^/    /'
  fi
fi
