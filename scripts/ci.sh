#!/usr/bin/env bash
# Run lint, elab, the tests and the mutants that have joined, then print one summary line
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
pass=0
fail=0
count() {
  local line
  line=$(grep -E '^(test: )?[0-9]+ passed, [0-9]+ failed$' "$1" | tail -n 1 | sed 's/^test: //')
  if [ -z "$line" ]; then
    fail=$((fail + 1))
  else
    pass=$((pass + ${line%% passed*}))
    line=${line#*, }
    fail=$((fail + ${line%% failed*}))
  fi
}
mkdir -p build
for step in lint elab; do
  echo "== make $step"
  if make --no-print-directory "$step"; then pass=$((pass + 1)); else fail=$((fail + 1)); fi
done
echo "== make test"
make --no-print-directory test 2>&1 | tee build/ci-test.log
count build/ci-test.log
echo "== mutants"
python3 scripts/mutants.py run 2>&1 | tee build/ci-mutants.log
count build/ci-mutants.log
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
