#!/usr/bin/env bash
# Build every testbench, run every test list in parallel, then print one summary line
#   test_all.sh <unit>...   (BUILD sets the build folder, STG_JOBS the parallel runs)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
export STG_ROOT=$root
out=${BUILD:-$root/build}
mkdir -p "$out"
jobs=${STG_JOBS:-$(nproc)}
started=$(date +%s)

# List the cluster and top-level testbenches first, as they take longest to build and run
builds=()
[ -f "$root/dv/cluster/tests.txt" ] && builds+=("$root/dv/cluster tb_top $out/cluster")
[ -f "$root/dv/top/tests.txt" ] && builds+=("$root/dv/top tb_top $out/top")
for unit in "$@"; do
  builds+=("$root/dv/unit/$unit tb_$unit $out/$unit")
done

# Check the register offsets of the specification, the C header and the RTL
regs_fail=0
if python3 "$root/scripts/check_regs.py" >"$out/check-regs.log" 2>&1; then
  echo "PASS check_regs"
else
  regs_fail=1
  echo "FAIL check_regs, log $out/check-regs.log"
  grep MISMATCH "$out/check-regs.log" | sed 's/^/    /'
fi

# Build one testbench and print its run lines, longest expected first
build_and_list() {
  local dir top build
  read -r dir top build <<<"$1"
  mkdir -p "$build"
  if STG_BUILD_JOBS=$build_jobs bash "$root/scripts/build_tb.sh" "$dir" "$top" "$build" \
      >"$build/build.out" 2>&1; then
    bash "$root/scripts/test_list.sh" "$dir" "$top" "$build" | sort -t $'\t' -k1,1nr >"$build/runs.tsv"
    while IFS= read -r line; do
      printf '%s\n' "$line"
    done <"$build/runs.tsv"
  fi
  cat "$build/build.out" >&2
}
export -f build_and_list
export root
export build_jobs=$(( (jobs + 1) / 2 ))

# Build three testbenches at a time and start the runs of each one as soon as it is built. The
# cluster build leads, because its longest test ends the run. Builds and the first runs share
# the cores for a while, which keeps every core busy.
echo "== building ${#builds[@]} testbenches and running their tests, $jobs at a time"
printf '%s\n' "${builds[@]}" | xargs -P 3 -d '\n' -n 1 bash -c 'build_and_list "$1"' _ |
  xargs -P "$jobs" -d '\n' -n 1 bash "$root/scripts/run_one.sh" | tee "$out/test-results.txt"

# Report the builds and count a failed one as a failed test
: >"$out/test-build.log"
fail_builds=0
for entry in "${builds[@]}"; do
  read -r dir top build <<<"$entry"
  cat "$build/build.out" >>"$out/test-build.log" 2>/dev/null
  if [ ! -x "$build/obj/$top" ] || grep -q "^FAIL build" "$build/build.out" 2>/dev/null; then
    echo "FAIL build $dir"
    tail -n 40 "$build/build.out" 2>/dev/null | sed 's/^/    /'
    fail_builds=$((fail_builds + 1))
  fi
done

# Sum the wall and processor times of the runs
read -r wall cpu < <(sed -n 's/^[A-Z-]* [^ ]* (\([0-9]*\)s, \([0-9]*\)s CPU.*/\1 \2/p' "$out/test-results.txt" |
  awk '{ w += $1; c += $2 } END { print w + 0, c + 0 }')
echo "test runs: $wall s wall and $cpu s CPU summed over the tests, $(( $(date +%s) - started )) s in all with $jobs jobs"
pass=$(( $(grep -c '^PASS' "$out/test-results.txt") + 1 - regs_fail ))
fail=$(( $(grep -c '^FAIL' "$out/test-results.txt") + fail_builds + regs_fail ))
known=$(grep -c '^KNOWN-FAIL' "$out/test-results.txt")
echo "known failures: $known"
echo "test: $pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
