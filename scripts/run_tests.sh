#!/usr/bin/env bash
# Build and run one testbench directory
#   run_tests.sh <test-dir> <top-module> <build-dir> [test-name-filter]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
export STG_ROOT=$root
dir=$1
top=$2
build=$3
filter=${4:-}
timeout_s=${STG_TEST_TIMEOUT:-900}

mkdir -p "$build"
echo "== build $top"
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -O2 --build-jobs "$(nproc)" \
    -Mdir "$build/obj" --top-module "$top" -o "$top" \
    -f "$root/rtl/stg_ttcc.f" -f "$dir/files.f" >"$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "FAIL build $top"
  echo "0 passed, 1 failed"
  exit 1
fi

pass=0
fail=0
while read -r name args; do
  case "$name" in ''|'#'*) continue ;; esac
  if [ -n "$filter" ] && [ "$name" != "$filter" ]; then continue; fi
  log="$build/$name.log"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$timeout_s" "$build/obj/$top" +verilator+rand+reset+2 $args >"$log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  if [ $rc -eq 0 ] && tail -n 5 "$log" | grep -q "TEST PASSED" && ! grep -q "%Error\|Assertion failed\|assertion .* failed" "$log"; then
    echo "PASS $name (${secs}s)"
    pass=$((pass + 1))
  else
    [ $rc -eq 124 ] && echo "time-out after ${timeout_s}s" >>"$log"
    echo "FAIL $name (${secs}s, exit $rc), log $log"
    tail -n 15 "$log" | sed 's/^/    /'
    fail=$((fail + 1))
  fi
done <"$dir/tests.txt"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
