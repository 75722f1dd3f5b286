#!/usr/bin/env bash
# Build every testbench, run every test list in parallel, then print one summary line
#   test_all.sh <unit>...
# BUILD sets the build folder, STG_JOBS the jobs (default: all cores) and STG_TEST_LIST the list
# in each testbench folder (default tests.txt). A testbench without that list is left out.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
export STG_ROOT=$root
out=${BUILD:-$root/build}
mkdir -p "$out"
jobs=${STG_JOBS:-$(nproc)}
list=${STG_TEST_LIST:-tests.txt}
started=$(date +%s)

# List the cluster and top-level testbenches first, as they take longest to build and run
builds=()
[ -f "$root/dv/cluster/$list" ] && builds+=("$root/dv/cluster tb_top $out/cluster")
[ -f "$root/dv/top/$list" ] && builds+=("$root/dv/top tb_top $out/top")
for unit in "$@"; do
  [ -f "$root/dv/unit/$unit/$list" ] && builds+=("$root/dv/unit/$unit tb_$unit $out/$unit")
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

# Collect the run lines of every list, each tagged with its build
: >"$out/runs.tsv"
for index in "${!builds[@]}"; do
  read -r dir top build <<<"${builds[$index]}"
  mkdir -p "$build"
  rm -f "$build/build.out"
  bash "$root/scripts/test_list.sh" "$dir" "$top" "$build" | sed "s/^/$index\t/" >>"$out/runs.tsv"
done

# Write one make rule per build and per run, and let make keep the jobs within STG_JOBS. The
# runs are listed longest first, so the builds of the longest runs start first and each run
# starts as soon as its build is done. The compile of a build takes its jobs from the same
# limit, because make passes its job slots to the make of the build. Every other run also waits
# for the first build (the cluster's), because runs hold their job slot for minutes and would
# otherwise starve its compile, which leads to the longest runs.
sort -t $'\t' -k2,2nr -s "$out/runs.tsv" >"$out/runs.sorted.tsv"
{
  echo "all:"
  for index in "${!builds[@]}"; do
    read -r dir top build <<<"${builds[$index]}"
    echo "build-$index:"
    printf '\t+@bash %s/scripts/build_tb.sh %s %s %s >%s/build.out 2>&1; rc=$$?; cat %s/build.out >&2; exit $$rc\n' \
      "$root" "$dir" "$top" "$build" "$build" "$build"
  done
  number=0
  while IFS=$'\t' read -r index rest; do
    number=$((number + 1))
    echo "all: run-$number"
    if [ "$index" -eq 0 ]; then
      echo "run-$number: build-$index"
    else
      echo "run-$number: build-$index | build-0"
    fi
    printf '\t@bash %s/scripts/run_one.sh "$$(sed -n %dp %s/runs.sorted.tsv | cut -f 2-)"\n' \
      "$root" "$number" "$out"
  done <"$out/runs.sorted.tsv"
} >"$out/tests.mk"
echo "== building ${#builds[@]} testbenches and running $(wc -l <"$out/runs.sorted.tsv") tests, $jobs jobs at a time"
STG_BUILD_JOBS=jobserver make --no-print-directory -k -j "$jobs" -O -f "$out/tests.mk" SHELL=/bin/bash all |
  tee "$out/test-results.txt"

# Report the builds and count a failed one as a failed test
: >"$out/test-build.log"
fail_builds=0
for entry in "${builds[@]}"; do
  read -r dir top build <<<"$entry"
  cat "$build/build.out" >>"$out/test-build.log" 2>/dev/null
  if [ ! -x "$build/obj/$top" ] || ! grep -q "^built " "$build/build.out" 2>/dev/null; then
    echo "FAIL build $dir"
    tail -n 40 "$build/build.out" 2>/dev/null | sed 's/^/    /'
    fail_builds=$((fail_builds + 1))
  fi
done

# Sum the wall and processor times of the runs
read -r wall cpu < <(sed -n 's/^[A-Z-]* [^ ]* (\([0-9]*\)s, \([0-9]*\)s CPU.*/\1 \2/p' "$out/test-results.txt" |
  awk '{ w += $1; c += $2 } END { print w + 0, c + 0 }')
read -r build_wall build_cpu < <(sed -n 's/^built .* (\([0-9]*\) s, \([0-9]*\) s CPU)$/\1 \2/p' "$out/test-build.log" |
  awk '{ w += $1; c += $2 } END { print w + 0, c + 0 }')
echo "builds: $build_wall s wall and $build_cpu s CPU summed over the builds"
echo "test runs: $wall s wall and $cpu s CPU summed over the tests, $(( $(date +%s) - started )) s in all with $jobs jobs"
pass=$(( $(grep -c '^PASS' "$out/test-results.txt") + 1 - regs_fail ))
fail=$(( $(grep -c '^FAIL' "$out/test-results.txt") + fail_builds + regs_fail ))
known=$(grep -c '^KNOWN-FAIL' "$out/test-results.txt")
echo "known failures: $known"
echo "test: $pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
