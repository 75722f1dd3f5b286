#!/usr/bin/env bash
# Run one deliberate test bug on a copy of the tree and expect its assertion to fire
#   planted_fault.sh <fault-id> [test-name]
# The faults are listed in dv/faults/planted.tsv. The fault is applied to a copy in
# build/planted/<fault-id>, the suite's testbench is built there, and the test must fail with the
# named assertion. A run that passes, fails otherwise, or cannot build is reported as not caught.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
id=${1:?usage: planted_fault.sh <fault-id> [test-name]}
table=$root/dv/faults/planted.tsv
work=$root/build/planted/$id

# Look up the fault
row=$(grep -v '^#' "$table" | awk -F'\t' -v id="$id" '$1 == id')
if [ -z "$row" ]; then
  echo "FAIL planted $id: no such row in dv/faults/planted.tsv"
  exit 1
fi
IFS=$'\t' read -r _ file old new suite test assertion <<<"$row"
test=${2:-$test}
echo "== planted $id: $file, test $suite/$test, expecting $assertion"

# Copy the tree and apply the fault, which must match exactly one line
rm -rf "$work"
mkdir -p "$work/src"
cp -r "$root/rtl" "$root/dv" "$root/scripts" "$work/src/"
if ! python3 - "$work/src/$file" "$old" "$new" <<'PY'; then
import sys
path, old, new = sys.argv[1:4]
lines = open(path).read().split("\n")
hits = [i for i, line in enumerate(lines) if line == old]
if len(hits) != 1:
    print(f"the old text matches {len(hits)} lines of {path}")
    sys.exit(1)
lines[hits[0]] = new
open(path, "w").write("\n".join(lines))
print(f"applied at line {hits[0] + 1}")
PY
  echo "FAIL planted $id: the fault does not apply"
  exit 1
fi

# Run a proof in the copy and look for the failed assertion in its log
if [ "$suite" = formal ]; then
  BUILD=$work/build bash "$work/src/scripts/formal.sh" "$test"
  log=$work/build/formal/$test.log
  if grep -q "Assert failed.*$assertion" "$log"; then
    echo "CAUGHT planted $id: $assertion failed in proof $test"
    grep -m1 "Assert failed.*$assertion" "$log"
    exit 0
  fi
  echo "FAIL planted $id: $assertion did not fail in proof $test, log $log"
  exit 1
fi

# Build the testbench of the suite in the copy
case $suite in
  top) dir=dv/top ;;
  cluster) dir=dv/cluster ;;
  *)
    echo "FAIL planted $id: unknown suite $suite"
    exit 1
    ;;
esac
if ! bash "$work/src/scripts/build_tb.sh" "$work/src/$dir" tb_top "$work/build"; then
  echo "FAIL planted $id: the testbench does not build"
  exit 1
fi

# Run the test and look for the assertion
line=$(bash "$work/src/scripts/test_list.sh" "$work/src/$dir" tb_top "$work/build" "$test")
if [ -z "$line" ]; then
  echo "FAIL planted $id: no test $test in $dir/tests.txt"
  exit 1
fi
result=$(bash "$work/src/scripts/run_one.sh" "$line")
echo "$result" | head -1
log=$work/build/$test.log
if grep -q "assertion $assertion failed" "$log"; then
  echo "CAUGHT planted $id: $assertion fired in $test"
  grep -m1 "assertion $assertion failed" "$log"
  exit 0
fi
echo "FAIL planted $id: $assertion did not fire in $test, log $log"
exit 1
