#!/usr/bin/env bash
# Build every testbench, run every test list in parallel, then print one summary line
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
export STG_ROOT=$root
jobs=$(nproc)
builds=()
for unit in "$@"; do
  builds+=("$root/dv/unit/$unit tb_$unit $root/build/$unit")
done
[ -f "$root/dv/top/tests.txt" ] && builds+=("$root/dv/top tb_top $root/build/top")

# Build the testbenches, a few at a time
printf '%s\n' "${builds[@]}" | STG_BUILD_JOBS=2 xargs -P "$(( (jobs + 1) / 2 ))" -L 1 bash "$root/scripts/build_tb.sh" \
  >"$root/build/test-build.log" 2>&1
cat "$root/build/test-build.log"

# Collect and run every test line
: >"$root/build/test-runs.tsv"
fail_builds=0
for entry in "${builds[@]}"; do
  read -r dir top build <<<"$entry"
  if [ ! -x "$build/obj/$top" ] || grep -q "FAIL build $top" "$root/build/test-build.log"; then
    echo "FAIL build $top"
    fail_builds=$((fail_builds + 1))
    continue
  fi
  grep -v '^\s*\(#.*\)\?$' "$dir/tests.txt" | while read -r name args; do
    printf '%s\t%s\t%s\n' "$build/obj/$top" "$build/$name.log" "$name $args"
  done >>"$root/build/test-runs.tsv"
done
xargs -P "$jobs" -d '\n' -n 1 bash "$root/scripts/run_one.sh" <"$root/build/test-runs.tsv" | tee "$root/build/test-results.txt"
pass=$(grep -c '^PASS' "$root/build/test-results.txt")
fail=$(( $(grep -c '^FAIL' "$root/build/test-results.txt") + fail_builds ))
echo "test: $pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
