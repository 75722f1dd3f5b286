#!/usr/bin/env bash
# Timing check of one stage report of the OpenROAD flow
#   timing_report.sh [-r <report stem>] <flow make arguments>
# The stem defaults to 2_floorplan_final. The script fails on a missing report, a missing or
# unparsed path group and on negative setup slack.

set -u -o pipefail

stem=2_floorplan_final
if [ "${1:-}" = "-r" ]; then
  stem=$2
  shift 2
fi
if [ $# -eq 0 ]; then
  echo "usage: $0 [-r <report stem>] -C <flow home> DESIGN_CONFIG=<config.mk> WORK_HOME=<dir> FLOW_VARIANT=<name>" >&2
  exit 2
fi

# Ask the flow where its reports are
reports_dir=$(make --no-print-directory "$@" print-REPORTS_DIR 2>/dev/null | sed -n 's/^REPORTS_DIR: //p')
if [ -z "$reports_dir" ]; then
  echo "FAIL: the flow did not report its reports folder"
  exit 1
fi
report=$reports_dir/$stem.rpt
echo "== timing of $report"
if [ ! -s "$report" ]; then
  echo "FAIL: report missing"
  exit 1
fi

# List the worst path of each path group as: check group corner slack
paths=$(awk '
  /report_checks -path_delay max$/ { check = "setup"; next }
  /report_checks -path_delay min$/ { check = "hold"; next }
  /report_checks -unconstrained$/ || /^====/ && check != "" && seen { check = "" }
  check != "" && /^Path Group:/ { group = $3; seen = 1 }
  check != "" && /^Corner:/ { corner = $2 }
  check != "" && /slack \((MET|VIOLATED)\)/ { print check, group, corner, $1 }
' "$report")
echo "check  group         corner  slack (ns)"
awk '{ printf "%-6s %-13s %-7s %8s\n", $1, $2, $3, $4 }' <<<"$paths"

failed=0
if ! grep -q '^setup clk ' <<<"$paths"; then
  echo "FAIL: no setup path of clock clk in the report"
  failed=1
fi
while read -r check group corner slack; do
  [ -z "$check" ] && continue
  if [[ ! $slack =~ ^-?[0-9]+\.[0-9]+$ ]]; then
    echo "FAIL: $check slack of $group unparsed: $slack"
    failed=1
    continue
  fi
  negative=$(awk -v s="$slack" 'BEGIN { print (s < 0) }')
  [ "$negative" = 1 ] || continue

  # Before the resizer buffers them, the reset nets drive every flop from one pin, so their
  # recovery and removal paths show that fanout and not the design.
  if [ "$group" = asynchronous ] && [[ $stem =~ ^(2_|3_global) ]]; then
    echo "not checked: $check of the asynchronous group before the reset nets are buffered"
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
