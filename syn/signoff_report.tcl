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
# Check the supply grid and the SRAM macro supply pins
# A pin counts as joined when at least one Metal4 to Metal5 via of its net lands on its Metal4
# bars.
puts $out "== power"
foreach net_name {VDD VSS} {
  puts $out "grid $net_name [check_power_grid -net $net_name]"
}
foreach inst [$block getInsts] {
  if { ![string match RM_IHPSG13_* [[$inst getMaster] getName]] } {
    continue
  }
  foreach pin_name {VDD! VDDARRAY! VSS!} {
    set iterm [$inst findITerm $pin_name]
    if { $iterm eq "NULL" || [$iterm getNet] eq "NULL" } {
      puts $out "macro [$inst getName] $pin_name none 0"
      continue
    }
    set net [$iterm getNet]
    set bars {}
    foreach shape [$iterm getGeometries] {
      lassign $shape layer rect
      if { [$layer getName] eq "Metal4" } {
        lappend bars [list [$rect xMin] [$rect yMin] [$rect xMax] [$rect yMax]]
      }
    }
    set vias 0
    foreach swire [$net getSWires] {
      foreach sbox [$swire getWires] {
        if { ![$sbox isVia] } {
          continue
        }
        set via [$sbox getTechVia]
        if { $via eq "NULL" } {
          set via [$sbox getBlockVia]
        }
        if { [[$via getBottomLayer] getName] ne "Metal4" } {
          continue
        }
        foreach bar $bars {
          lassign $bar x0 y0 x1 y1
          if { [$sbox xMin] < $x1 && [$sbox xMax] > $x0 && [$sbox yMin] < $y1 && [$sbox yMax] > $y0 } {
            incr vias
            break
          }
        }
      }
    }
    puts $out "macro [$inst getName] $pin_name [$net getName] $vias"
  }
}

close $out
puts "Wrote $report_file"
