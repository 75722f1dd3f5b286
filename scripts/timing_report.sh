#!/usr/bin/env bash
# Timing and routing check of the OpenROAD flow's reports
#   timing_report.sh [-r <report stem>] <flow make arguments>
#   timing_report.sh --signoff <flow make arguments>
# The first form checks the setup slack of one stage report (2_floorplan_final by default).
# The second checks a finished layout: every net routed, no router DRC violation, no negative
# setup or hold slack at each corner and clock of the block's constraints, no negative recovery
# or removal slack at the asynchronous reset pins, no negative slack on the bounded paths
# between two clocks, a connected VDD and VSS grid, and every SRAM macro supply pin joined by
# Metal5 vias. A missing figure fails. A block without SRAM macros passes the last check only
# when its report shows exactly that.

set -u -o pipefail

mode=stage
stem=2_floorplan_final
if [ "${1:-}" = "-r" ]; then
  stem=$2
  shift 2
elif [ "${1:-}" = "--signoff" ]; then
  mode=signoff
  shift
fi
if [ $# -eq 0 ]; then
  echo "usage: $0 [-r <report stem> | --signoff] -C <flow home> DESIGN_CONFIG=<config.mk> WORK_HOME=<dir> FLOW_VARIANT=<name>" >&2
  exit 2
fi

# Ask the flow where its reports and logs are
reports_dir=$(make --no-print-directory "$@" print-REPORTS_DIR 2>/dev/null | sed -n 's/^REPORTS_DIR: //p')
log_dir=$(make --no-print-directory "$@" print-LOG_DIR 2>/dev/null | sed -n 's/^LOG_DIR: //p')
if [ -z "$reports_dir" ] || [ -z "$log_dir" ]; then
  echo "FAIL: the flow did not report its reports and logs folders"
  exit 1
fi

is_negative() {
  awk -v s="$1" 'BEGIN { exit !(s < 0) }'
}

# Check a finished layout
if [ "$mode" = signoff ]; then
  results_dir=$(make --no-print-directory "$@" print-RESULTS_DIR 2>/dev/null | sed -n 's/^RESULTS_DIR: //p')
  report=$reports_dir/6_signoff.rpt
  route_metrics=$log_dir/5_2_route.json
  final_sdc=$results_dir/6_final.sdc
  echo "== sign-off figures of $report"
  failed=0
  for file in "$report" "$route_metrics" "$final_sdc"; do
    if [ ! -s "$file" ]; then
      echo "FAIL: $file missing"
      exit 1
    fi
  done
  for section in routing slack resets power; do
    if ! grep -q "^== $section$" "$report"; then
      echo "FAIL: section $section missing"
      exit 1
    fi
  done

  # Routed nets
  nets=$(sed -n 's/^signal_nets \([0-9][0-9]*\)$/\1/p' "$report")
  unrouted=$(sed -n 's/^unrouted_nets \([0-9][0-9]*\)$/\1/p' "$report")
  if [ -z "$nets" ] || [ -z "$unrouted" ] || [ "$nets" -eq 0 ]; then
    echo "FAIL: net counts unparsed"
    exit 1
  fi
  echo "signal nets $nets, unrouted $unrouted"
  if [ "$unrouted" -ne 0 ]; then
    grep '^unrouted ' "$report"
    echo "FAIL: $unrouted nets without wires"
    failed=1
  fi

  # Router DRC count
  drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
    "$route_metrics" 2>/dev/null)
  if [[ ! $drc =~ ^[0-9]+$ ]]; then
    echo "FAIL: router DRC count unparsed"
    exit 1
  fi
  echo "router DRC violations $drc"
  if [ "$drc" -ne 0 ]; then
    echo "FAIL: $drc DRC violations after detailed routing"
    failed=1
  fi

  # Take the clocks from the constraints of the routed block
  clocks=$(sed -n 's/^create_clock -name \([A-Za-z_][A-Za-z0-9_]*\) .*/\1/p' "$final_sdc" | sort -u)
  if [ -z "$clocks" ]; then
    echo "FAIL: no clock in $final_sdc"
    exit 1
  fi

  # Sources of the asynchronous reset and set pins
  resets=$(sed -n '/^== resets$/,/^== [a-z]*$/p' "$report" | grep -v '^== ')
  reset_pins=$(sed -n 's/^reset_pins \([0-9][0-9]*\)$/\1/p' <<<"$resets")
  from_cells=$(sed -n 's/^reset_from_cells \([0-9][0-9]*\)$/\1/p' <<<"$resets")
  tied=$(sed -n 's/^reset_tied \([0-9][0-9]*\)$/\1/p' <<<"$resets")
  undriven=$(sed -n 's/^reset_undriven \([0-9][0-9]*\)$/\1/p' <<<"$resets")
  if [ -z "$reset_pins" ] || [ -z "$from_cells" ] || [ -z "$tied" ] || [ -z "$undriven" ]; then
    echo "FAIL: reset pin counts unparsed"
    exit 1
  fi
  from_ports=0
  reset_ports=""
  while read -r tag port count; do
    [ -z "$tag" ] && continue
    if [ "$tag" != reset_from_port ] || [[ ! ${count:-} =~ ^[0-9]+$ ]]; then
      echo "FAIL: reset line unparsed: $tag $port $count"
      exit 1
    fi
    from_ports=$((from_ports + count))
    reset_ports="$reset_ports $port"
  done < <(grep '^reset_from_port ' <<<"$resets")
  echo "asynchronous reset and set pins $reset_pins: from ports$reset_ports $from_ports, from other cells $from_cells, tied $tied, undriven $undriven"
  grep '^reset_driver ' <<<"$resets"
  if [ $((from_ports + from_cells + tied + undriven)) -ne "$reset_pins" ]; then
    echo "FAIL: reset pin counts do not add up"
    exit 1
  fi
  if [ "$undriven" -ne 0 ]; then
    echo "FAIL: $undriven reset pins without a driver"
    failed=1
  fi
  # Worst slack per check, corner and clock
  lines=$(sed -n '/^== slack$/,/^== [a-z]*$/p' "$report" | grep -v '^== ')
  echo "check    corner clock        slack (ns)  startpoint -> endpoint"
  while read -r check corner group slack startpoint endpoint; do
    [ -z "$check" ] && continue
    if [[ ! $check =~ ^(setup|hold|recovery|removal|crossing)$ ]] || [ -z "$endpoint" ]; then
      echo "FAIL: line unparsed: $check $corner $group $slack $startpoint $endpoint"
      failed=1
      continue
    fi
    printf '%-8s %-6s %-12s %9s   %s -> %s\n' "$check" "$corner" "$group" "$slack" "$startpoint" "$endpoint"
    if [[ ! $slack =~ ^-?[0-9]+\.[0-9]+$ ]]; then
      echo "FAIL: slack unparsed: $slack"
      failed=1
    elif is_negative "$slack"; then
      echo "FAIL: negative $check slack of $group at the $corner corner"
      failed=1
    fi
  done <<<"$lines"

  # Every clock needs setup and hold at both corners, the reset pins recovery and removal, and
  # two clocks the bounded paths between them both ways
  crossings=""
  if [ "$(wc -w <<<"$clocks")" -eq 2 ]; then
    crossings="clk_to_bg_clk bg_clk_to_clk"
  fi
  for corner in slow fast; do
    for clock in $clocks; do
      for check in setup hold; do
        if ! grep -q "^$check $corner $clock " <<<"$lines"; then
          echo "FAIL: no $check figure of $clock at the $corner corner"
          failed=1
        fi
      done
    done
    for check in recovery removal; do
      if ! grep -q "^$check $corner asynchronous " <<<"$lines"; then
        echo "FAIL: no $check figure of the reset pins at the $corner corner"
        failed=1
      fi
    done
    for crossing in $crossings; do
      if ! grep -q "^crossing $corner $crossing " <<<"$lines"; then
        echo "FAIL: no figure of the paths $crossing at the $corner corner"
        failed=1
      fi
    done
  done

  # Supply grid and SRAM macro supply pins
  power=$(sed -n '/^== power$/,/^== [a-z]*$/p' "$report" | grep -v '^== ')
  for net in VDD VSS; do
    state=$(sed -n "s/^grid $net //p" <<<"$power")
    echo "grid $net connected: ${state:-missing}"
    if [ "$state" != 1 ]; then
      echo "FAIL: the $net grid is not connected"
      failed=1
    fi
  done
  # A block whose synthesized netlist has no SRAM macro must have none after routing either
  macros=$(awk '$1 == "macro" { print $2 }' <<<"$power" | sort -u)
  placed=$(sed -n 's/^macros \([0-9][0-9]*\)$/\1/p' <<<"$power")
  netlist=$results_dir/1_2_yosys.v
  if [ -z "$placed" ] || [ ! -s "$netlist" ]; then
    echo "FAIL: macro count or synthesized netlist missing"
    failed=1
  elif ! grep -qE '^ *RM_IHPSG13_[A-Za-z0-9_]+ ' "$netlist"; then
    if [ "$placed" -eq 0 ] && [ -z "$macros" ]; then
      echo "no SRAM macro in this block, none in its synthesized netlist"
    else
      echo "FAIL: $placed SRAM macros after routing, none in the synthesized netlist"
      failed=1
    fi
  elif [ -z "$macros" ]; then
    echo "FAIL: no SRAM macro in the power section"
    failed=1
  fi
  for macro in $macros; do
    for pin in VDD! VDDARRAY! VSS!; do
      expected=VDD
      [ "$pin" = VSS! ] && expected=VSS
      read -r net vias < <(awk -v m="$macro" -v p="$pin" '$1 == "macro" && $2 == m && $3 == p { print $4, $5 }' <<<"$power")
      echo "macro $macro $pin on ${net:-none}, $vias vias from Metal5"
      if [ "${net:-}" != "$expected" ] || [[ ! ${vias:-} =~ ^[0-9]+$ ]] || [ "$vias" -eq 0 ]; then
        echo "FAIL: $pin of $macro not joined to $expected by Metal5"
        failed=1
      fi
    done
  done

  if [ $failed -ne 0 ]; then
    echo "sign-off check FAILED"
    exit 1
  fi
  echo "sign-off check passed"
  exit 0
fi

report=$reports_dir/$stem.rpt
echo "== timing of $report"
if [ ! -s "$report" ]; then
  echo "FAIL: report missing"
  exit 1
fi
# List the worst path of each path group as: check group corner slack kind, where kind is reset
# for a path that ends at an asynchronous reset pin and data for any other
paths=$(awk '
  /report_checks -path_delay max$/ { check = "setup"; next }
  /report_checks -path_delay min$/ { check = "hold"; next }
  /report_checks -unconstrained$/ || /^====/ && check != "" && seen { check = "" }
  check != "" && /^Startpoint:/ { kind = "data" }
  check != "" && /library (recovery|removal) time/ { kind = "reset" }
  check != "" && /^Path Group:/ { group = $3; seen = 1 }
  check != "" && /^Corner:/ { corner = $2 }
  check != "" && /slack \((MET|VIOLATED)\)/ { print check, group, corner, $1, kind }
' "$report")
echo "check  group         corner  slack (ns)  path end"
awk '{ printf "%-6s %-13s %-7s %8s    %s\n", $1, $2, $3, $4, $5 }' <<<"$paths"

failed=0
if ! grep -q '^setup clk ' <<<"$paths"; then
  echo "FAIL: no setup path of clock clk in the report"
  failed=1
fi
while read -r check group corner slack kind; do
  [ -z "$check" ] && continue
  if [[ ! $slack =~ ^-?[0-9]+\.[0-9]+$ ]] || [[ ! ${kind:-} =~ ^(data|reset)$ ]]; then
    echo "FAIL: $check slack of $group unparsed: $slack ${kind:-}"
    failed=1
    continue
  fi
  negative=$(awk -v s="$slack" 'BEGIN { print (s < 0) }')
  [ "$negative" = 1 ] || continue

  # Before the resizer buffers them, the reset nets drive every flop from one pin, so a path that
  # ends at a reset pin shows that fanout and not the design. Such a path also leads the bounded
  # group between the clocks there, and hides the other paths of that group.
  if [ "$kind" = reset ] && [[ $stem =~ ^(2_|3_global) ]]; then
    echo "not checked: $check of the $group group, whose worst path ends at a reset pin before the reset nets are buffered"
    continue
  fi

  # Hold is repaired after clock tree synthesis, so it only counts from then on
  if [ "$check" = hold ] && [[ $stem =~ ^[23]_ ]]; then
    echo "not checked: hold of $group with ideal clocks, before hold repair"
    continue
  fi
  echo "FAIL: negative $check slack in group $group at the $corner corner ($slack ns)"
  failed=1
done <<<"$paths"

if [ $failed -ne 0 ]; then
  echo "timing check FAILED"
  exit 1
fi
echo "timing check passed"
