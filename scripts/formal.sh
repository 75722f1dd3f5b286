#!/usr/bin/env bash
# Run the SymbiYosys proofs in parallel, then print one summary line
#   formal.sh [proof-name]
# STG_JOBS sets how many proofs run at once (default: the number of cores)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
list=$root/dv/formal/proofs.txt
build=${BUILD:-$root/build}/formal
filter=${1:-}
jobs=${STG_JOBS:-$(nproc)}
export TMPDIR=${TMPDIR:-/tmp}
# shellcheck source=scripts/child_cpu.sh
source "$root/scripts/child_cpu.sh"

if ! command -v sby >/dev/null 2>&1; then
  echo "formal: sby not found"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi
mkdir -p "$build"

# Run one proof under its wall-clock limit and print its result line
run_one() {
  local known=$1 name=$2 file=$3 limit=$4
  local log=$build/$name.log start rc status detail seconds tasks passed results_seen
  start=$(date +%s)
  rm -rf "$build/$name" "$build/${name}"_*
  (cd "$root/$(dirname "$file")" && timeout -k 10 "$limit" sby -f --prefix "$build/$name" \
    "$(basename "$file")") >"$log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  child_cpu
  tasks=$(grep -c 'DONE (' "$log")
  passed=$(grep -c 'DONE (PASS, rc=0)' "$log")
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    status="FAIL (timed out after $limit s)"
  elif [ "$rc" -ne 0 ] || [ "$tasks" -eq 0 ] || [ "$passed" -ne "$tasks" ]; then
    results_seen=$(grep -o 'DONE ([A-Z]*' "$log" | sed 's/DONE (//' | sort -u | tr '\n' ' ' |
      sed 's/ $//')
    status="FAIL (${results_seen:+$results_seen, }rc=$rc)"
  else
    status="PASS"
  fi
  if [ -n "$known" ]; then
    if [ "$status" = "PASS" ]; then
      status="FAIL (passes, remove its known: mark)"
    else
      status="KNOWN-$status"
    fi
  fi
  detail=
  [ "$status" != "${status#* }" ] && detail=${status#* }
  printf '%-10s %-24s %5d s %6d s CPU  %s\n' "${status%% *}" "$name" "$seconds" "$child_cpu_s" \
    "$detail"
  if [ "${status%% *}" != "PASS" ]; then
    grep -h 'DONE (\|ERROR\|Assert failed\|failed assertion' "$log" | head -n 5 | sed 's/^/    /'
    echo "    log: $log"
  fi
  return 0
}
export -f run_one child_cpu
export build root

# Read the list: [known:]name sby-file limit-in-seconds
runs=$(mktemp "$build/runs.XXXXXX")
results=${runs/runs./results.}
trap 'rm -f "$runs" "$results"' EXIT
while read -r name file limit rest; do
  case "$name" in '' | '#'*) continue ;; esac
  known=
  if [ "${name#known:}" != "$name" ]; then
    known=known
    name=${name#known:}
  fi
  if [ -z "$file" ] || [ -z "$limit" ] || [ -n "$rest" ] || [ ! -f "$root/$file" ]; then
    echo "formal: bad line in $list: $name $file $limit $rest"
    echo "formal: 0 passed, 1 failed"
    exit 1
  fi
  [ -n "$filter" ] && [ "$filter" != "$name" ] && continue
  printf '%s\t%s\t%s\t%s\n' "${known:--}" "$name" "$file" "$limit" >>"$runs"
done <"$list"
if [ ! -s "$runs" ]; then
  echo "formal: no proof named '$filter' in $list"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi

# Start every proof, the given number at a time
echo "formal: $(wc -l <"$runs") proofs, $jobs at a time"
xargs -P "$jobs" -d '\n' -n 1 bash -c \
  'IFS=$'"'"'\t'"'"' read -r known name file limit <<<"$0"; [ "$known" = - ] && known=; run_one "$known" "$name" "$file" "$limit"' \
  <"$runs" | tee "$results"
pass=$(grep -c '^PASS' "$results")
fail=$(grep -c '^FAIL' "$results")
known=$(grep -c '^KNOWN-FAIL' "$results")
cpu=$(awk '$4 == "s" && $7 == "CPU" { sum += $5 } END { printf "%d", sum }' "$results")
echo "formal: $cpu s of processor time"
[ "$known" -gt 0 ] && echo "formal: $known known failures"
echo "formal: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
