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
threads=${STG_MODEL_THREADS:-4}
nodes=$(sed -n 's/^  NODES: \([0-9][0-9]*\);$/\1/p' "$model")
if [ -z "$nodes" ]; then
  echo "model: node count not found in $model"
  exit 1
fi

# Install rumur when it is missing
if ! command -v rumur >/dev/null; then
  echo "== installing rumur"
  apt-get update && apt-get install -y rumur || { echo "model: rumur could not be installed"; exit 1; }
fi

# Split scenarios 0 and 1 into one run per faulty node, which together cover
# their whole state space, so that each run stays within the time limit.
# Scenario 0 runs three times per faulty node: the safety properties with one
# vector of the faulty node, in two runs that split its codes in halves, and
# every property with neither that vector nor the fifth transmission of the
# faulty node.
runs=""
for scenario in $scenarios; do
  if [ "$scenario" = 0 ]; then
    for faulty in $(seq 0 $((nodes - 1))); do
      runs="$runs $scenario:$faulty:safety_low $scenario:$faulty:safety_high $scenario:$faulty:liveness"
    done
  elif [ "$scenario" = 1 ]; then
    for faulty in $(seq 0 $((nodes - 1))); do
      runs="$runs $scenario:$faulty"
    done
  else
    runs="$runs $scenario"
  fi
done

mkdir -p "$build"
status=0
for run in $runs; do
  scenario=${run%%:*}
  name=stg_cluster_$scenario
  label="scenario $scenario"
  check=
  if [ "$run" != "$scenario" ]; then
    faulty=${run#*:}
    if [ "$faulty" != "${faulty%:*}" ]; then
      check=${faulty#*:}
      faulty=${faulty%%:*}
    fi
    name=${name}_faulty_$faulty
    label="$label, faulty node $faulty"
  fi
  if [ -n "$check" ]; then
    name=${name}_$check
    label="$label, $check"
  fi
  echo "== $label: generating the verifier"

  # Set the scenario constant, and the faulty node of a split run, in a copy
  sed "s/^  SCENARIO: 0;/  SCENARIO: $scenario;/" "$model" >"$build/$name.m"
  if ! grep -q "^  SCENARIO: $scenario;" "$build/$name.m"; then
    echo "model: scenario constant not found in $model"
    exit 1
  fi
  if [ "$run" != "$scenario" ]; then
    sed -i -e "s/^  FAULTY_FIRST: 0;/  FAULTY_FIRST: $faulty;/" \
      -e "s/^  FAULTY_LAST: NODES - 1;/  FAULTY_LAST: $faulty;/" "$build/$name.m"
    if ! grep -q "^  FAULTY_FIRST: $faulty;" "$build/$name.m" ||
      ! grep -q "^  FAULTY_LAST: $faulty;" "$build/$name.m"; then
      echo "model: faulty node constants not found in $model"
      exit 1
    fi
  fi

  # Leave out the liveness proof and half the vector codes, or the faulty node's
  # vector and fifth transmission
  if [ "$check" = safety_low ] || [ "$check" = safety_high ]; then
    codes=$(sed -n 's/^  VECTOR_CODES: \([0-9][0-9]*\);$/\1/p' "$model")
    if [ -z "$codes" ]; then
      echo "model: vector codes not found in $model"
      exit 1
    fi
    half=$((codes / 2))
    if [ "$check" = safety_low ]; then
      range="s/^  VECTOR_LAST: VECTOR_CODES;/  VECTOR_LAST: $half;/"
      want="^  VECTOR_LAST: $half;"
    else
      range="s/^  VECTOR_FIRST: 1;/  VECTOR_FIRST: $((half + 1));/"
      want="^  VECTOR_FIRST: $((half + 1));"
    fi
    sed -i -e "s/^  CHECK_PROGRESS: true;/  CHECK_PROGRESS: false;/" -e "$range" "$build/$name.m"
    if ! grep -q "^  CHECK_PROGRESS: false;" "$build/$name.m" || ! grep -q "$want" "$build/$name.m"; then
      echo "model: liveness switch or vector range not found in $model"
      exit 1
    fi
  elif [ "$check" = liveness ]; then
    sed -i -e "s/^  COLD_VECTORS: 1;/  COLD_VECTORS: 0;/" -e "s/^  FAULT_BUDGET: 5;/  FAULT_BUDGET: 4;/" "$build/$name.m"
    if ! grep -q "^  COLD_VECTORS: 0;" "$build/$name.m" || ! grep -q "^  FAULT_BUDGET: 4;" "$build/$name.m"; then
      echo "model: vector count or fault budget not found in $model"
      exit 1
    fi
  fi

  # Generate and compile the verifier
  rumur --threads "$threads" --output "$build/$name.c" "$build/$name.m" || { echo "FAIL $label: rumur failed"; status=1; continue; }
  cc -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || { echo "FAIL $label: verifier does not build"; status=1; continue; }

  # Run it, a time-out is a failure. The load average at its end goes beside the time,
  # because the machine may be shared.
  echo "== $label: checking with $threads threads (log in $build/$name.log)"
  start=$(date +%s)
  timeout "$limit" stdbuf -oL "$build/$name" >"$build/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  load=$(cut -d ' ' -f 1 /proc/loadavg)
  summary=$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -n 1 | sed -e 's/^[[:space:]]*//' -e 's/\.$//')
  if [ "$rc" -eq 124 ]; then
    echo "FAIL $label: not complete within $limit s (load $load)"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$build/$name.log"; then
    reason=$(grep -A 2 'error trace for' "$build/$name.log" | tail -n 1 | sed -e 's/^[[:space:]]*//' -e 's/\.$//')
    echo "FAIL $label: ${reason:-verifier exit $rc} ($summary)"
    status=1
  else
    echo "PASS $label: $summary ($seconds s, $threads threads, load $load)"
  fi
done
exit $status
