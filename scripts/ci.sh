#!/usr/bin/env bash
# Run lint, elab, the tests, coverage, formal and the mutants, then print one summary line
# STG_JOBS sets the jobs of every step (default: all cores).
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
export STG_JOBS=${STG_JOBS:-$(nproc)}
pass=0
fail=0
started=$(date +%s)

# Add a step's summary line to the totals. A step without one counts as one check, passed only
# if it exited with 0, and a failed exit is never counted as a pass.
count() {
  local log=$1 rc=$2 line passed failed
  line=$(grep -E '^([a-z]+: )?[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 | sed 's/^[a-z]*: //')
  if [ -z "$line" ]; then
    if [ "$rc" -eq 0 ]; then pass=$((pass + 1)); else fail=$((fail + 1)); fi
    return
  fi
  passed=${line%% passed*}
  line=${line#*, }
  failed=${line%% failed*}
  [ "$rc" -ne 0 ] && [ "$failed" -eq 0 ] && failed=1
  pass=$((pass + passed))
  fail=$((fail + failed))
}

# Run one make target with its log in build/ci-<target>.log
step() {
  local target=$1 rc begin
  begin=$(date +%s)
  echo "== make $target"
  make --no-print-directory "$target" 2>&1 | tee "build/ci-$target.log"
  rc=${PIPESTATUS[0]}
  echo "== make $target: exit $rc after $(( $(date +%s) - begin )) s"
  count "build/ci-$target.log" "$rc"
}

mkdir -p build
step lint
step elab

# Start the proofs beside the simulations, at a lower priority, so that they take the cores that
# the runs leave idle and never hold back the longest run
echo "== make formal, in the background"
formal_begin=$(date +%s)
nice -n 10 make --no-print-directory formal >build/ci-formal.log 2>&1 &
formal_pid=$!

step test
step coverage

step mutants

wait "$formal_pid"
rc=$?
cat build/ci-formal.log
echo "== make formal: exit $rc, $(( $(date +%s) - formal_begin )) s after its start"
count build/ci-formal.log "$rc"

echo "ci: $(( $(date +%s) - started )) s with $STG_JOBS jobs"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
