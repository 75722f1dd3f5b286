#!/usr/bin/env bash
# Post-synthesis timing report

set -u -o pipefail

if [ $# -eq 0 ]; then
  echo "usage: $0 -C <flow home> DESIGN_CONFIG=<config.mk> WORK_HOME=<dir> FLOW_VARIANT=<name>" >&2
  exit 2
fi
flow_args=("$@")

failures=()
fail() {
  echo "FAIL: $*"
  failures+=("$*")
}

# Ask the flow for its folders
echo "== locating flow results"
flow_vars=$(make --no-print-directory "${flow_args[@]}" print-RESULTS_DIR print-LOG_DIR print-REPORTS_DIR \
  print-OBJECTS_DIR print-CORNERS 2>&1) || {
  echo "$flow_vars"
  echo "FAIL: the flow did not report its folders"
  exit 1
}
flow_var() { sed -n "s/^$1: //p" <<<"$flow_vars"; }
results_dir=$(flow_var RESULTS_DIR)
log_dir=$(flow_var LOG_DIR)
reports_dir=$(flow_var REPORTS_DIR)
objects_dir=$(flow_var OBJECTS_DIR)
corners=$(flow_var CORNERS)
for name in results_dir log_dir reports_dir objects_dir corners; do
  if [ -z "${!name}" ]; then
    echo "FAIL: flow variable for $name is empty"
    exit 1
  fi
done

# Check the inputs exist
odb=2_floorplan.odb
sdc=2_floorplan.sdc
netlist=$results_dir/1_2_yosys.v
for file in "$results_dir/$odb" "$results_dir/$sdc" "$netlist" "$reports_dir/synth_stat.txt" \
  "$reports_dir/synth_check.txt" "$log_dir/1_1_yosys_canonicalize.log" "$log_dir/1_2_yosys.log"; do
  if [ ! -s "$file" ]; then
    echo "FAIL: missing $file"
    exit 1
  fi
done

tcl=$objects_dir/timing_report.tcl
data=$objects_dir/timing_report.dat
rm -f "$data"

cat >"$tcl" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(STG_TIMING_ODB) $::env(STG_TIMING_SDC)

set out [open $::env(STG_TIMING_DATA) w]
proc emit {args} {
  puts $::out [join $args "\t"]
  flush $::out
}

# Time data pins only
# The reset nets are not buffered before placement, so recovery and removal checks on the
# asynchronous reset pins would report the unbuffered fanout, not the design.
sta::set_recovery_removal_checks_enabled 0
emit checks recovery_removal_disabled

# Map instance paths to module names from the hierarchical netlist
set module_of [dict create]
set netlist [open $::env(STG_TIMING_NETLIST) r]
while {[gets $netlist line] >= 0} {
  if {[regexp {^module\s+\\?([A-Za-z0-9_]+)\$stg_ttcc\.(\S+)\s*\(} $line -> module path]} {
    dict set module_of $path $module
  }
}
close $netlist
emit modules [dict size $module_of]

proc module_path {name} {
  set parts [split [string map {\\ ""} $name] /]
  set best ""
  for {set i 1} {$i < [llength $parts]} {incr i} {
    set prefix [join [lrange $parts 0 [expr {$i - 1}]] .]
    if {[dict exists $::module_of $prefix]} {
      set best $prefix
    }
  }
  return $best
}

proc unit_of {name} {
  set path [module_path $name]
  if {$path eq ""} {
    return "stg_ttcc"
  }
  return [dict get $::module_of $path]
}

proc top_unit_of {name} {
  set first [lindex [split [string map {\\ ""} $name] /] 0]
  if {[dict exists $::module_of $first]} {
    return [dict get $::module_of $first]
  }
  return "stg_ttcc"
}

# Count cells and area per module
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_cells 0
set std_area 0.0
set macros 0
set macro_area 0.0
set unit_cells [dict create]
set unit_area [dict create]
set top_cells [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    continue
  }
  incr std_cells
  set std_area [expr {$std_area + $area}]
  set unit [unit_of [$inst getName]]
  if {![dict exists $unit_cells $unit]} {
    dict set unit_cells $unit 0
    dict set unit_area $unit 0.0
  }
  dict incr unit_cells $unit
  dict incr top_cells [top_unit_of [$inst getName]]
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + $area}]
}
emit design std_cells $std_cells
emit design std_area [format %.1f $std_area]
emit design macros $macros
emit design macro_area [format %.1f $macro_area]
dict for {unit count} $unit_cells {
  emit module $unit $count [format %.1f [dict get $unit_area $unit]]
}
dict for {unit count} $top_cells {
  emit unit $unit $count
}

# Check that every register and port is constrained
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops > $::env(STG_TIMING_CHECK)
emit checks setup_checked

proc path_depth {path_end} {
  set outputs 0
  set first 1
  set from_port 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {$first} {
      set from_port [$pin is_top_level_port]
      set first 0
    }
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      incr outputs
    }
  }
  # The launching register or macro output is not a logic level
  if {$from_port} {
    return $outputs
  }
  return [expr {max($outputs - 1, 0)}]
}

# Report slack per corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
    if {[llength $worst] == 0} {
      emit missing $corner $check
      continue
    }
    set wns [get_property [lindex $worst 0] slack]
    set violators [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0.0]
    set tns 0.0
    foreach path_end $violators {
      set tns [expr {$tns + [get_property $path_end slack]}]
    }
    emit slack $corner $check [format %.3f $wns] [format %.3f $tns] [llength $violators]
  }
}

# List the worst setup paths at the first corner
set corner [lindex $::env(CORNERS) 0]
set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 20 \
  -endpoint_path_count 1 -sort_by_slack]
set rank 0
foreach path_end [lrange $paths 0 19] {
  incr rank
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set start_clock [get_name [get_property $path_end startpoint_clock]]
  set end_clock [get_name [get_property $path_end endpoint_clock]]
  emit path $corner $rank [format %.3f [get_property $path_end slack]] [path_depth $path_end] \
    [unit_of $start] [unit_of $end] $start_clock $end_clock $start $end
}

# Find the worst setup endpoint of every module
set worst_of [dict create]
set ends_of [dict create]
foreach path_end [find_timing_paths -path_delay max -corner $corner -group_path_count 10000000 \
  -endpoint_path_count 1] {
  set end [get_full_name [get_property $path_end endpoint]]
  set unit [unit_of $end]
  set slack [get_property $path_end slack]
  dict incr ends_of $unit
  if {![dict exists $worst_of $unit] || $slack < [lindex [dict get $worst_of $unit] 0]} {
    set start [get_full_name [get_property $path_end startpoint]]
    dict set worst_of $unit [list $slack [path_depth $path_end] [unit_of $start] $start $end]
  }
}
dict for {unit worst} $worst_of {
  lassign $worst slack depth start_unit start end
  emit unit_worst $corner $unit [dict get $ends_of $unit] [format %.3f $slack] $depth $start_unit $start $end
}

# List the worst hold endpoints per corner
foreach hold_corner $::env(CORNERS) {
  set rank 0
  foreach path_end [find_timing_paths -path_delay min -corner $hold_corner -group_path_count 5 \
    -endpoint_path_count 1 -sort_by_slack] {
    incr rank
    if {$rank > 5} {
      break
    }
    emit hold_path $hold_corner $rank [format %.3f [get_property $path_end slack]] \
      [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]
  }
}

emit done
close $out
EOF

# Run the timing session in the flow environment
echo "== timing at corners: $corners"
STG_TIMING_ODB=$odb STG_TIMING_SDC=$sdc STG_TIMING_NETLIST=$netlist STG_TIMING_DATA=$data \
  STG_TIMING_CHECK=$objects_dir/timing_check.txt \
  make --no-print-directory "${flow_args[@]}" run RUN_SCRIPT="$tcl" RUN_LOG_NAME_STEM=timing_report \
  >"$log_dir/timing_report.make.log" 2>&1
status=$?
if [ $status -ne 0 ] || [ ! -s "$data" ] || ! grep -q '^done$' "$data"; then
  tail -20 "$log_dir/timing_report.log" 2>/dev/null
  echo "FAIL: the timing session did not finish (see $log_dir/timing_report.log)"
  exit 1
fi
if grep -q '^\[ERROR' "$log_dir/timing_report.log"; then
  grep '^\[ERROR' "$log_dir/timing_report.log"
  fail "the timing session reported errors"
fi

field() { awk -F'\t' -v key="$1" -v name="$2" '$1 == key && $2 == name { print $3 }' "$data"; }

# Report the design size
echo
echo "== design"
for name in std_cells std_area macros macro_area; do
  value=$(field design $name)
  if [[ ! $value =~ ^[0-9.]+$ ]]; then
    fail "design $name missing"
  else
    printf '%-12s %s\n' "$name" "$value"
  fi
done
if [ "$(awk -F'\t' '$1 == "modules" { print $2 }' "$data")" = "0" ]; then
  fail "no module of the hierarchy was found in $netlist"
fi

# Report slack per corner
echo
echo "== slack in ns"
echo "Clocks are ideal and nets carry no wire load before placement. Recovery and removal checks"
echo "on the unbuffered reset nets are left out. Hold is shown before any hold repair."
if ! grep -q '^checks	recovery_removal_disabled$' "$data"; then
  fail "recovery and removal checks were not switched off, so reset timing would mask the data paths"
fi
printf '%-6s %-6s %10s %12s %10s\n' corner check wns tns endpoints
for corner in $corners; do
  for check in setup hold; do
    line=$(awk -F'\t' -v c="$corner" -v k="$check" '$1 == "slack" && $2 == c && $3 == k' "$data")
    if [ -z "$line" ]; then
      fail "$corner $check slack missing"
      continue
    fi
    IFS=$'\t' read -r _ _ _ wns tns count <<<"$line"
    if [[ ! $wns =~ ^-?[0-9]+\.[0-9]+$ ]] || [[ ! $tns =~ ^-?[0-9]+\.[0-9]+$ ]]; then
      fail "$corner $check slack unparsed: $line"
      continue
    fi
    printf '%-6s %-6s %10s %12s %10s\n' "$corner" "$check" "$wns" "$tns" "$count"
    if [ "$check" = setup ] && awk -v s="$wns" 'BEGIN { exit !(s < 0) }'; then
      fail "$corner setup slack is negative ($wns ns)"
    fi
  done
done

# List the worst setup paths
first_corner=${corners%% *}
echo
echo "== worst setup paths at $first_corner (slack ns, logic levels, start and end unit)"
paths=$(awk -F'\t' '$1 == "path"' "$data")
if [ -z "$paths" ]; then
  fail "no setup path reported at $first_corner"
else
  awk -F'\t' '{ printf "%2d %8s %3s  %-26s -> %-26s %s -> %s\n", $3, $4, $5, $6, $7, $10, $11 }' <<<"$paths"
  echo
  echo "-- failing paths among these, per start module"
  failing=$(awk -F'\t' '$4 < 0 { count[$6]++ } END { for (u in count) printf "%-28s %d\n", u, count[u] }' <<<"$paths" | sort)
  echo "${failing:-none}"
fi

# Report the worst setup endpoint per module
echo
echo "== worst setup endpoint per module at $first_corner (endpoints, slack ns, logic levels, start module)"
worst=$(awk -F'\t' -v c="$first_corner" '$1 == "unit_worst" && $2 == c' "$data")
if [ -z "$worst" ]; then
  fail "worst setup endpoint per module missing"
else
  awk -F'\t' '{ printf "%-22s %6d %8s %3s  %-22s %s -> %s\n", $3, $4, $5, $6, $7, $8, $9 }' <<<"$worst" | sort -k3,3n
fi

# List the worst hold endpoints
echo
echo "== worst hold endpoints (slack ns)"
holds=$(awk -F'\t' '$1 == "hold_path" { printf "%-6s %d %8s  %s -> %s\n", $2, $3, $4, $5, $6 }' "$data")
if [ -z "$holds" ]; then
  fail "hold paths missing"
else
  echo "$holds"
fi

# Report cells per unit and per module
echo
echo "== standard cells per unit"
units=$(awk -F'\t' '$1 == "unit" { printf "%-28s %8d\n", $2, $3 }' "$data" | sort)
modules=$(awk -F'\t' '$1 == "module" { printf "%-28s %8d %12.1f\n", $2, $3, $4 }' "$data" | sort)
if [ -z "$units" ] || [ -z "$modules" ]; then
  fail "cells per unit missing"
else
  echo "$units"
  echo
  echo "-- per module, submodules excluded"
  printf '%-28s %8s %12s\n' module cells "area um2"
  echo "$modules"
fi

# Check the timing setup
echo
echo "== timing setup checks"
check_file=$objects_dir/timing_check.txt
if ! grep -q '^checks	setup_checked$' "$data" || [ ! -f "$check_file" ]; then
  fail "check_setup did not run"
elif [ -s "$check_file" ]; then
  head -40 "$check_file"
  fail "check_setup reported unconstrained, unclocked or looped timing"
else
  echo "no unclocked register, unconstrained endpoint, multiply clocked pin or combinational loop"
fi

# Scan the synthesis reports
echo
echo "== synthesis checks"
logs=("$log_dir/1_1_yosys_canonicalize.log" "$log_dir/1_2_yosys.log")
problems=$(sed -n 's/.*Found and reported \([0-9]*\) problems.*/\1/p' "$reports_dir/synth_check.txt" | tail -1)
if [ -z "$problems" ]; then
  fail "synth_check.txt has no problem count"
else
  echo "yosys check problems: $problems"
  [ "$problems" -eq 0 ] || fail "yosys check reported $problems problems"
fi
latches=$(grep -c 'Latch inferred' "${logs[@]}" | awk -F: '{ n += $NF } END { print n + 0 }')
latch_cells=$(grep -c 'sg13g2_dl[hl]' "$netlist")
echo "latches inferred: $latches, latch cells: $latch_cells"
[ "$latches" -eq 0 ] && [ "$latch_cells" -eq 0 ] || fail "latches in the netlist"
multiple=$(grep -ciE 'multiple (conflicting )?drivers|driven by multiple' "${logs[@]}" "$reports_dir/synth_check.txt" |
  awk -F: '{ n += $NF } END { print n + 0 }')
echo "multiply driven net messages: $multiple"
[ "$multiple" -eq 0 ] || fail "multiply driven nets"
unmapped=$(awk 'NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /^\$/ { n += $1 } END { print n + 0 }' "$reports_dir/synth_stat.txt")
echo "unmapped cells: $unmapped"
[ "$unmapped" -eq 0 ] || fail "unmapped cells in the netlist"
echo "-- yosys warnings"
grep -h '^Warning:' "${logs[@]}" | sort | uniq -c | sort -rn | head -30

echo
if [ ${#failures[@]} -ne 0 ]; then
  echo "timing report FAILED: ${#failures[@]} problem(s)"
  exit 1
fi
echo "timing report passed"
