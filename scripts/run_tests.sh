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

# Run the selected lines of the list
grep -v '^\s*\(#.*\)\?$' "$dir/tests.txt" | while read -r name args; do
  if [ -z "$filter" ] || [ "$name" = "$filter" ]; then
    printf '%s\t%s\t%s\n' "$build/obj/$top" "$build/$name.log" "$name $args"
  fi
done >"$build/runs.tsv"
if [ ! -s "$build/runs.tsv" ]; then
  echo "no test named '$filter' in $dir/tests.txt"
  echo "0 passed, 1 failed"
  exit 1
fi
xargs -P "$jobs" -d '\n' -n 1 bash "$root/scripts/run_one.sh" <"$build/runs.tsv" >"$build/results.txt"
cat "$build/results.txt"
pass=$(grep -c '^PASS' "$build/results.txt")
fail=$(grep -c '^FAIL' "$build/results.txt")
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
