#!/usr/bin/env bash
# Build every testbench, run every test list in parallel, then print one summary line
#   test_all.sh <unit>...   (BUILD sets the build folder)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
export STG_ROOT=$root
out=${BUILD:-$root/build}
mkdir -p "$out"
jobs=$(nproc)
builds=()
for unit in "$@"; do
  builds+=("$root/dv/unit/$unit tb_$unit $out/$unit")
done
[ -f "$root/dv/top/tests.txt" ] && builds+=("$root/dv/top tb_top $out/top")
[ -f "$root/dv/cluster/tests.txt" ] && builds+=("$root/dv/cluster tb_top $out/cluster")

# Check the register offsets of the specification, the C header and the RTL
regs_fail=0
if python3 "$root/scripts/check_regs.py" >"$out/check-regs.log" 2>&1; then
  echo "PASS check_regs"
else
  regs_fail=1
  echo "FAIL check_regs, log $out/check-regs.log"
  grep MISMATCH "$out/check-regs.log" | sed 's/^/    /'
fi

# Build the testbenches, a few at a time
printf '%s\n' "${builds[@]}" | STG_BUILD_JOBS=2 xargs -P "$(( (jobs + 1) / 2 ))" -L 1 bash "$root/scripts/build_tb.sh" \
  >"$out/test-build.log" 2>&1
cat "$out/test-build.log"

# Collect every test line, and run the longest expected first
: >"$out/test-runs.tsv"
fail_builds=0
for entry in "${builds[@]}"; do
  read -r dir top build <<<"$entry"
  if [ ! -x "$build/obj/$top" ] || grep -q "FAIL build $top .*$build\$" "$out/test-build.log"; then
    echo "FAIL build $dir"
    fail_builds=$((fail_builds + 1))
    continue
  fi
  bash "$root/scripts/test_list.sh" "$dir" "$top" "$build" >>"$out/test-runs.tsv"
done
sort -t $'\t' -k1,1nr "$out/test-runs.tsv" | cut -f 2- |
  xargs -P "$jobs" -d '\n' -n 1 bash "$root/scripts/run_one.sh" | tee "$out/test-results.txt"
pass=$(( $(grep -c '^PASS' "$out/test-results.txt") + 1 - regs_fail ))
fail=$(( $(grep -c '^FAIL' "$out/test-results.txt") + fail_builds + regs_fail ))
known=$(grep -c '^KNOWN-FAIL' "$out/test-results.txt")
echo "known failures: $known"
echo "test: $pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
