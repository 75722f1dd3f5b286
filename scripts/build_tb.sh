#!/usr/bin/env bash
# Build one testbench with Verilator
#   build_tb.sh <test-dir> <top-module> <build-dir>
# STG_BUILD_JOBS sets the parallel compile jobs (default: all cores), and jobserver takes them
# from the make that runs this script.
# STG_COVERAGE=1 adds line and user coverage of the RTL, with the testbench files (dv/) left
# out, and makes <build-dir>/cov, where scripts/run_one.sh has each run write <test>.dat.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
# shellcheck source=scripts/child_cpu.sh
source "$root/scripts/child_cpu.sh"
export STG_ROOT=$root
dir=$1
top=$2
build=$3
jobs=(-j "${STG_BUILD_JOBS:-$(nproc)}")
[ "${STG_BUILD_JOBS:-}" = jobserver ] && jobs=()
obj=$build/obj
log=$build/build.log
mkdir -p "$build"
echo "== build $top in $build"
start=$(date +%s)

fail() {
  tail -40 "$log"
  echo "FAIL build $top in $build"
  exit 1
}

# Run Verilator from the top of the tree with relative paths, so that the generated C++ does not
# depend on where the tree is, and ccache reuses the compiles of another copy (mutants)
verilate() {
  (cd "$root" && STG_ROOT=. verilator "$@")
}
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
fi

# Coverage of the RTL only: a build with coverage has the folder cov, one without has none
rm -rf "$build/cov"
cov_args=()
if [ "${STG_COVERAGE:-0}" = 1 ]; then
  mkdir -p "$build/cov"
  printf '`verilator_config\ncoverage_off -file "dv/*"\n' >"$build/coverage.vlt"
  cov_args=(--coverage-line --coverage-user "$build/coverage.vlt")
fi

common=(--assert -Wno-fatal -Wno-lint -Wno-style --x-assign fast --x-initial unique -O2 "${cov_args[@]}")

# Translate to C++
if ! verilate --cc --exe --main --timing "${common[@]}" \
    -Mdir "$obj" --top-module "$top" -o "$top" \
    -f "$root/rtl/stg_ttcc.f" -f "$dir/files.f" >"$log" 2>&1; then
  fail
fi

# Compile with -O2, except very large files
# A testbench whose tests are inlined into one coroutine yields a file of several megabytes that
# takes longer to optimize than the rest of the model together, and it runs little of the
# simulation time. Compile such files without optimization and without the precompiled header,
# whose flags must match.
{
  echo "include V$top.mk"
  echo "OPT_FAST := -O2"
  echo "OPT_GLOBAL := -O2"
  find "$obj" -maxdepth 1 -name "V${top}*.cpp" ! -name '*__Slow*.cpp' -size +4M -printf '%f\n' |
    while read -r file; do
      echo "${file%.cpp}.o: private OPT_FAST := -O0"
      echo "${file%.cpp}.o: private VK_PCH_I_FAST := -include V${top}__pch.h"
    done
} >"$obj/stg_build.mk"
if ! make -C "$obj" -f stg_build.mk "${jobs[@]}" >>"$log" 2>&1; then
  fail
fi

# Report the wall and processor time of the build
child_cpu
cpu=$child_cpu_s
echo "built $top in $build ($(($(date +%s) - start)) s, $cpu s CPU)"
