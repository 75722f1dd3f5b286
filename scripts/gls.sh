#!/usr/bin/env bash
# Gate-level simulation of the full-size synthesized netlist
#   gls.sh [<top-level test> [<plusargs>]]
# Synthesizes the design as make synth does (or reuses its netlist), then runs the reset check
# in Icarus with the PDK's cell models and one top-level test in Verilator on the netlist.
# The reset check must also fail once with the resets left released (+no_reset).

set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export STG_ROOT=$root
build=${BUILD:-$root/build}
out=$build/gls
test_name=${1:-two_nodes_static}
test_args=${2:-+seed=1 +rate=0 +cycles=2}
jobs=${STG_BUILD_JOBS:-2}
mkdir -p "$out"

fail() {
  echo "FAIL gls: $1"
  exit 1
}

for tool in iverilog vvp verilator yosys; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point to the OpenROAD flow scripts"
[ -d "${PDK_ROOT:-}/ihp-sg13g2" ] || fail "PDK_ROOT does not hold ihp-sg13g2"

# GLS_BLOCK=reduced takes the controller with 32 message buffers instead of the full size
variant=base
block=full
if [ "${GLS_BLOCK:-full}" = reduced ]; then
  variant=reduced
  block=reduced
fi
flow_args=(-C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build/syn"
  FLOW_VARIANT=$variant STG_BLOCK=$block)
cell_lib=$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
cell_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
cell_models=("$cell_dir/sg13g2_stdcell.v" "$cell_dir/sg13g2_udp.v")
sram_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram
sram_macros="RM_IHPSG13_1P_1024x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_256x32_c2_bm_bist"

# Use the PDK's functional SRAM models, for the gate-level runs only
sram_models=()
sram_libs=()
for macro in $sram_macros; do
  sram_models+=("$sram_dir/verilog/$macro.v")
  sram_libs+=("$sram_dir/lib/${macro}_typ_1p20V_25C.lib")
done
sram_models+=("$sram_dir/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v"
  "$sram_dir/verilog/RM_IHPSG13_2P_core_behavioral_ideal.v"
  "$sram_dir/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v")

# Synthesize the full design
echo "== synthesis of block $block"
if ! TMPDIR=/tmp TERM=${TERM:-dumb} make --no-print-directory "${flow_args[@]}" synth \
    >"$out/synth.log" 2>&1; then
  tail -20 "$out/synth.log"
  fail "synthesis"
fi
results=$(make --no-print-directory "${flow_args[@]}" print-RESULTS_DIR 2>/dev/null |
  sed -n 's/^RESULTS_DIR: //p')
netlist=$results/1_2_yosys.v
[ -s "$netlist" ] || fail "netlist $netlist missing"
echo "netlist $netlist"

# Check the reset from unknown state in Icarus
echo "== gls_reset in Icarus"
if ! iverilog -g2012 -gno-specify -DFUNCTIONAL -o "$out/reset.vvp" -s tb_gls_reset \
    "$root/dv/gls/tb_gls_reset.sv" "$netlist" "${cell_models[@]}" "${sram_models[@]}" \
    >"$out/reset_build.log" 2>&1; then
  tail -20 "$out/reset_build.log"
  fail "Icarus build"
fi
vvp -n "$out/reset.vvp" | tee "$out/reset.log"
grep -q '^PASS gls_reset' "$out/reset.log" || fail "gls_reset"

# Check that the same run without a reset is caught
echo "== gls_reset with the resets left released, must fail"
vvp -n "$out/reset.vvp" +no_reset >"$out/no_reset.log" 2>&1
grep -E "^(PASS|FAIL) gls_reset" "$out/no_reset.log"
grep -q '^FAIL gls_reset' "$out/no_reset.log" || fail "gls_reset did not catch unknown outputs"

# Flatten the netlist over the cells' Liberty functions for Verilator
echo "== flatten the netlist for Verilator"
{
  echo "read_liberty -ignore_miss_func $cell_lib"
  for lib in "${sram_libs[@]}"; do
    echo "read_liberty -lib $lib"
  done
  echo "read_verilog $netlist"
  echo "hierarchy -top stg_ttcc"
  echo "setattr -mod -unset keep_hierarchy"
  echo "flatten"
  echo "opt_clean"
  echo "write_verilog -noattr $out/stg_ttcc_flat.v"
} >"$out/flatten.ys"
yosys -q -l "$out/flatten.log" "$out/flatten.ys" >/dev/null 2>&1 || fail "flattening"

# Leave out the covergroups and proof checkers, which bind to RTL modules
grep -v -e '/dv/common/stg_dv_cover' -e '/dv/formal/' "$root/dv/top/files.f" >"$out/files.f"

# Build the top-level testbench around the netlist
# The headers in dv/gls/include come first and replace the tests that read internal registers.
echo "== build tb_top on the netlist"
obj=$out/obj
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -O1 -DFUNCTIONAL -DSTG_NETLIST \
    -Mdir "$obj" --top-module tb_top -o tb_top +incdir+"$root/dv/gls/include" \
    "$out/stg_ttcc_flat.v" "${sram_models[@]}" -f "$out/files.f" \
    >"$out/build.log" 2>&1; then
  tail -20 "$out/build.log"
  fail "Verilator translation"
fi
if ! make -C "$obj" -f Vtb_top.mk -j "$jobs" OPT_FAST=-O1 OPT_GLOBAL=-O1 >>"$out/build.log" 2>&1; then
  tail -20 "$out/build.log"
  fail "Verilator compile"
fi

# Run the shortened top-level test from random register contents
echo "== $test_name on the netlist ($test_args)"
# shellcheck disable=SC2086
"$obj/tb_top" +test="$test_name" $test_args +verilator+rand+reset+2 +verilator+seed+1 |
  tee "$out/$test_name.log"
grep -q "^TEST PASSED" "$out/$test_name.log" || fail "$test_name on the netlist"
echo "gls passed"
