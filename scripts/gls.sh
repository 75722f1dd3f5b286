#!/usr/bin/env bash
# Gate-level simulation of the full-size synthesized netlist
#   gls.sh [<top-level test> [<plusargs>]]
# Synthesizes the design as make synth does (or reuses its netlist), then runs the reset check
# in Icarus with the PDK's cell models and one top-level test in Verilator with the netlist as
# node 0 beside an RTL node 1. The reset check must also fail once with the resets left released
# (+no_reset). STG_BUILD_JOBS sets the build jobs (default 2).

set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export STG_ROOT=$root
build=${BUILD:-$root/build}
out=$build/gls
test_name=${1:-two_nodes_static}
test_args=${2:-+seed=1 +rate=0 +cycles=24}
jobs=${STG_BUILD_JOBS:-2}
mkdir -p "$out"

fail() {
  echo "FAIL gls: $1"
  exit 1
}

# Print the wall time of each step
begin_step() {
  step_name=$1
  step_start=$(date +%s)
  echo "== $step_name"
}

end_step() {
  echo "== $step_name: $(($(date +%s) - step_start)) s"
}

for tool in iverilog vvp verilator yosys; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point to the OpenROAD flow scripts"
[ -d "${PDK_ROOT:-}/ihp-sg13g2" ] || fail "PDK_ROOT does not hold ihp-sg13g2"

# GLS_BLOCK=reduced takes the controller with 32 message buffers instead of the full size
variant=base
block=full
buffers=128
if [ "${GLS_BLOCK:-full}" = reduced ]; then
  variant=reduced
  block=reduced
  buffers=32
fi
flow_args=(-C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build/syn"
  FLOW_VARIANT=$variant STG_BLOCK=$block)
cell_lib=$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
cell_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
cell_models=("$cell_dir/sg13g2_stdcell.v" "$cell_dir/sg13g2_udp.v")
sram_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram

# Take the macro list from the flow configuration, so that every macro in the netlist has a model
sram_macros=$(make --no-print-directory "${flow_args[@]}" print-SRAM_MACROS 2>/dev/null |
  sed -n 's/^SRAM_MACROS: //p')
[ -n "$sram_macros" ] || fail "no SRAM_MACROS in the flow configuration"
echo "SRAM macros: $sram_macros"

# Use the PDK's functional SRAM models, for the gate-level runs only
sram_models=()
sram_libs=()
for macro in $sram_macros; do
  [ -f "$sram_dir/verilog/$macro.v" ] || fail "no model of $macro in $sram_dir/verilog"
  sram_models+=("$sram_dir/verilog/$macro.v")
  sram_libs+=("$sram_dir/lib/${macro}_typ_1p20V_25C.lib")
done
sram_models+=("$sram_dir/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v"
  "$sram_dir/verilog/RM_IHPSG13_2P_core_behavioral_ideal.v"
  "$sram_dir/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v")

# Synthesize the design, or reuse the netlist of an earlier run
begin_step "synthesis of block $block"
if ! TMPDIR=/tmp TERM=${TERM:-dumb} make --no-print-directory "${flow_args[@]}" synth \
    >"$out/synth.log" 2>&1; then
  tail -20 "$out/synth.log"
  fail "synthesis"
fi
end_step
results=$(make --no-print-directory "${flow_args[@]}" print-RESULTS_DIR 2>/dev/null |
  sed -n 's/^RESULTS_DIR: //p')
netlist=$results/1_2_yosys.v
[ -s "$netlist" ] || fail "netlist $netlist missing"
echo "netlist $netlist"

# Check the reset from unknown state in Icarus
begin_step "gls_reset in Icarus"
if ! iverilog -g2012 -gno-specify -DFUNCTIONAL -o "$out/reset.vvp" -s tb_gls_reset \
    "$root/dv/gls/tb_gls_reset.sv" "$netlist" "${cell_models[@]}" "${sram_models[@]}" \
    >"$out/reset_build.log" 2>&1; then
  tail -20 "$out/reset_build.log"
  fail "Icarus build"
fi
vvp -n "$out/reset.vvp" | tee "$out/reset.log"
grep -q '^PASS gls_reset' "$out/reset.log" || fail "gls_reset"
end_step

# Check that the same run without a reset is caught
begin_step "gls_reset with the resets left released, must fail"
vvp -n "$out/reset.vvp" +no_reset >"$out/no_reset.log" 2>&1
grep -E "^(PASS|FAIL) gls_reset" "$out/no_reset.log"
grep -q '^FAIL gls_reset' "$out/no_reset.log" || fail "gls_reset did not catch unknown outputs"
end_step

# Flatten the netlist over the cells' Liberty functions, so that Verilator reads plain gates, and
# rename its top, so that the netlist node can sit beside the RTL node. A cell without a Liberty
# function (the clock gates) stops the flattening. The two registers that Yosys makes for the
# true and inverted outputs of a flip-flop are merged, so that Q_N never disagrees with Q.
begin_step "flatten the netlist for Verilator"
{
  echo "read_liberty -ignore_miss_func $cell_lib"
  echo "opt_merge"
  echo "opt_clean"
  for lib in "${sram_libs[@]}"; do
    echo "read_liberty -lib $lib"
  done
  echo "read_verilog $netlist"
  echo "hierarchy -check -top stg_ttcc"
  echo "setattr -mod -unset keep_hierarchy"
  echo "flatten"
  echo "opt_clean"
  echo "rename stg_ttcc stg_ttcc_netlist"
  echo "write_verilog -noattr $out/stg_ttcc_netlist.v"
} >"$out/flatten.ys"
yosys -q -l "$out/flatten.log" "$out/flatten.ys" >/dev/null 2>&1 || fail "flattening"
end_step

# Leave out the covergroups and proof checkers, which bind to RTL modules
grep -v -e '/dv/common/stg_dv_cover' -e '/dv/formal/' "$root/dv/top/files.f" >"$out/files.f"

# Translate the top-level testbench with the netlist as node 0 and the RTL as node 1
# The headers in dv/gls/include come first and replace the tests that read internal registers.
# Verilator's gate optimization is turned off (-fno-gate) because it did not finish within 14
# minutes on the netlist beside the testbench, while the whole translation takes about 4 minutes
# without it.
begin_step "translate tb_top with Verilator"
obj=$out/obj
rm -rf "$obj"
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -fno-gate -DFUNCTIONAL -DSTG_NETLIST \
    -DSTG_GLS_BUFFERS="$buffers" --verilate-jobs "$jobs" \
    -Mdir "$obj" --top-module tb_top -o tb_top +incdir+"$root/dv/gls/include" \
    -f "$root/rtl/stg_ttcc.f" "$out/stg_ttcc_netlist.v" "${sram_models[@]}" \
    "$root/dv/gls/stg_dv_gls_node.sv" -f "$out/files.f" >"$out/build.log" 2>&1; then
  tail -20 "$out/build.log"
  fail "Verilator translation"
fi
end_step

# Compile with -O1, and the testbench's test file of several megabytes without optimization, as
# scripts/build_tb.sh does
begin_step "compile tb_top"
{
  echo "include Vtb_top.mk"
  echo "OPT_FAST := -O1"
  echo "OPT_GLOBAL := -O1"
  find "$obj" -maxdepth 1 -name "Vtb_top*.cpp" ! -name '*__Slow*.cpp' -size +4M -printf '%f\n' |
    while read -r file; do
      echo "${file%.cpp}.o: private OPT_FAST := -O0"
      echo "${file%.cpp}.o: private VK_PCH_I_FAST := -include Vtb_top__pch.h"
    done
} >"$obj/stg_build.mk"
if ! make -C "$obj" -f stg_build.mk -j "$jobs" >>"$out/build.log" 2>&1; then
  tail -20 "$out/build.log"
  fail "Verilator compile"
fi
end_step

# Run the shortened top-level test from random register contents
begin_step "$test_name on the netlist ($test_args)"
# shellcheck disable=SC2086
"$obj/tb_top" +test="$test_name" $test_args +verilator+rand+reset+2 +verilator+seed+1 |
  tee "$out/$test_name.log"
grep -q "^TEST PASSED" "$out/$test_name.log" || fail "$test_name on the netlist"
end_step
echo "gls passed"
