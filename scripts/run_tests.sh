#!/usr/bin/env bash
# Build one testbench and run its test list
#   run_tests.sh <test-dir> <top-module> <build-dir> [test-name]
# STG_JOBS sets how many runs go in parallel (default 1)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
export STG_ROOT=$root
dir=$1
top=$2
build=$3
filter=${4:-}
jobs=${STG_JOBS:-1}

bash "$root/scripts/build_tb.sh" "$dir" "$top" "$build" || { echo "0 passed, 1 failed"; exit 1; }

# Run the selected lines of the list, longest first
bash "$root/scripts/test_list.sh" "$dir" "$top" "$build" "$filter" | sort -t $'\t' -k1,1nr |
  cut -f 2- >"$build/runs.tsv"
if [ ! -s "$build/runs.tsv" ]; then
  echo "no test named '$filter' in $dir/tests.txt or tests_extra.txt"
  echo "0 passed, 1 failed"
  exit 1
fi
xargs -P "$jobs" -d '\n' -n 1 bash "$root/scripts/run_one.sh" <"$build/runs.tsv" >"$build/results.txt"
cat "$build/results.txt"
pass=$(grep -c '^PASS' "$build/results.txt")
fail=$(grep -c '^FAIL' "$build/results.txt")
known=$(grep -c '^KNOWN-FAIL' "$build/results.txt")
[ "$known" -gt 0 ] && echo "$known known failures"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
