# Sign-off figures of a routed block

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report_file w]

# Count the signal nets that carry no wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terminals [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terminals < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  }
}
puts $out "== routing"
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $out "unrouted $name"
}

# Report the worst path of each check, corner and clock
# Slacks are in ns. A clock without a constrained path of a check gets no line, which the
# reading script treats as a missing figure.
proc stg_worst_path {out check delay corner group} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -path_group $group \
    -group_path_count 1]
  foreach path $paths {
    set slack [format %.3f [expr { [$path slack] * 1e9 }]]
    set endpoint [get_full_name [$path pin]]
    set startpoint [get_full_name [[[$path path] start_path] pin]]
    puts $out "$check $corner $group $slack $startpoint $endpoint"
  }
}

puts $out "== slack"
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      stg_worst_path $out $check $delay $corner $clock_name
    }
  }

  # The reset synchronizer outputs are timed as recovery and removal in their own group
  foreach {check delay} {recovery max removal min} {
    stg_worst_path $out $check $delay $corner asynchronous
  }
}
close $out
puts "Wrote $report_file"
