#!/usr/bin/env bash
# Run every unit testbench and the top-level tests, then print one summary line
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
pass=0
fail=0
run() {
  out=$(bash "$root/scripts/run_tests.sh" "$@" 2>&1 | tee /dev/stderr | tail -n 1)
  p=$(echo "$out" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\1/p')
  f=$(echo "$out" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\2/p')
  if [ -z "$p" ]; then
    fail=$((fail + 1))
  else
    pass=$((pass + p))
    fail=$((fail + f))
  fi
}
for unit in "$@"; do
  run "$root/dv/unit/$unit" "tb_$unit" "$root/build/$unit"
done
if [ -f "$root/dv/top/tests.txt" ]; then
  run "$root/dv/top" tb_top "$root/build/top"
fi
echo "test: $pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
