#!/usr/bin/env bash
# Model check startup, integration and membership with rumur
#   run_model.sh <build-dir> [scenario ...]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$1
shift
scenarios=${*:-0 1 2}
model=$root/dv/model/stg_cluster.m
limit=${STG_MODEL_SECONDS:-300}

# Install rumur when it is missing
if ! command -v rumur >/dev/null; then
  echo "== installing rumur"
  apt-get update && apt-get install -y rumur || { echo "model: rumur could not be installed"; exit 1; }
fi

mkdir -p "$build"
status=0
for scenario in $scenarios; do
  name=stg_cluster_$scenario
  echo "== scenario $scenario: generating the verifier"

  # Set the scenario constant in a copy of the model
  sed "s/^  SCENARIO: 0;/  SCENARIO: $scenario;/" "$model" >"$build/$name.m"
  if ! grep -q "^  SCENARIO: $scenario;" "$build/$name.m"; then
    echo "model: scenario constant not found in $model"
    exit 1
  fi

  # Generate and compile the verifier
  rumur --threads 2 --output "$build/$name.c" "$build/$name.m" || { status=1; continue; }
  cc -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || { status=1; continue; }

  # Run it, a time-out is a failure
  echo "== scenario $scenario: checking (log in $build/$name.log)"
  start=$(date +%s)
  timeout "$limit" stdbuf -oL "$build/$name" >"$build/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  summary=$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ "$rc" -eq 124 ]; then
    echo "FAIL scenario $scenario: not complete within $limit s"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$build/$name.log"; then
    reason=$(grep -A 2 'error trace for' "$build/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')
    echo "FAIL scenario $scenario: ${reason:-verifier exit $rc} ($summary)"
    status=1
  else
    echo "PASS scenario $scenario: $summary ($seconds s)"
  fi
done
exit $status
