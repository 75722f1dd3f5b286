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
proc stg_worst_path {out check delay corner group args} {
  if { [llength $args] == 0 } {
    set args [list -path_group $group]
  }
  set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 {*}$args]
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

  # Every asynchronous reset pin is timed as recovery and removal in its own group
  foreach {check delay} {recovery max removal min} {
    stg_worst_path $out $check $delay $corner asynchronous
  }

  # Report the bounded paths between the two clocks apart
  if { [llength [all_clocks]] == 2 } {
    foreach {from to} {clk bg_clk bg_clk clk} {
      stg_worst_path $out crossing max $corner ${from}_to_$to \
        -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# Trace each asynchronous reset and set pin back through buffers and inverters
proc stg_reset_root {net} {
  if { [info exists ::stg_reset_roots($net)] } {
    return $::stg_reset_roots($net)
  }
  set root [list none [$net getName]]
  foreach bterm [$net getBTerms] {
    if { [$bterm getIoType] eq "INPUT" } {
      set root [list port [$bterm getName]]
    }
  }
  foreach iterm [$net getITerms] {
    if { ![$iterm isOutputSignal] } {
      continue
    }
    set inst [$iterm getInst]
    set inputs {}
    foreach input [$inst getITerms] {
      if { [$input isInputSignal] } {
        lappend inputs $input
      }
    }
    set root [list cell "[$inst getName] [[$inst getMaster] getName]"]
    if { [regexp {^sg13g2_tie(hi|lo)$} [[$inst getMaster] getName]] } {
      set root [list tie [[$inst getMaster] getName]]
    } elseif { [llength $inputs] == 1 && [[lindex $inputs 0] getNet] ne "NULL"
      && [regexp {^sg13g2_(buf|inv|dlygate)} [[$inst getMaster] getName]] } {
      set root [stg_reset_root [[lindex $inputs 0] getNet]]
    }
  }
  set ::stg_reset_roots($net) $root
  return $root
}

puts $out "== resets"
set reset_pins 0
set reset_undriven 0
set reset_tied 0
array set reset_ports {}
array set reset_cells {}
foreach inst [$block getInsts] {
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getName] ni {RESET_B SET_B} } {
      continue
    }
    incr reset_pins
    set net [$iterm getNet]
    if { $net eq "NULL" } {
      set root {none unconnected}
    } else {
      set root [stg_reset_root $net]
    }
    lassign $root kind name
    switch $kind {
      port { incr reset_ports($name) }
      cell { incr reset_cells($name) }
      tie { incr reset_tied }
      default { incr reset_undriven }
    }
  }
}
puts $out "reset_pins $reset_pins"
foreach name [lsort [array names reset_ports]] {
  puts $out "reset_from_port $name $reset_ports($name)"
}
set from_cells 0
foreach name [array names reset_cells] {
  incr from_cells $reset_cells($name)
}
puts $out "reset_from_cells $from_cells"
puts $out "reset_tied $reset_tied"
puts $out "reset_undriven $reset_undriven"
foreach name [lrange [lsort [array names reset_cells]] 0 19] {
  puts $out "reset_driver $name $reset_cells($name)"
}

# Check the supply grid and the SRAM macro supply pins
# A pin counts as joined when at least one Metal4 to Metal5 via of its net lands on its Metal4
# bars.
puts $out "== power"
foreach net_name {VDD VSS} {
  puts $out "grid $net_name [check_power_grid -net $net_name]"
}
set macros 0
foreach inst [$block getInsts] {
  if { [string match RM_IHPSG13_* [[$inst getMaster] getName]] } {
    incr macros
  }
}
puts $out "macros $macros"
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
