#!/usr/bin/env bash
# Build one testbench with Verilator
#   build_tb.sh <test-dir> <top-module> <build-dir>
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
export STG_ROOT=$root
mkdir -p "$3"
echo "== build $2 in $3"
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -O2 --build-jobs "${STG_BUILD_JOBS:-$(nproc)}" \
    -Mdir "$3/obj" --top-module "$2" -o "$2" \
    -f "$root/rtl/stg_ttcc.f" -f "$1/files.f" >"$3/build.log" 2>&1; then
  tail -40 "$3/build.log"
  echo "FAIL build $2 in $3"
  exit 1
fi
