# Macro placement of the message handler block

# Place the four message RAM macros and the host buffer along the top edge of the core and the
# two transient buffers in its bottom corners, each with its pins towards the core. Macros are
# placed by hand because a net from a macro whose pins face another macro crosses that macro,
# and the global router's repair then stops on a buffer that it puts over the macro edge.
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [[ord::get_db_block] getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]
set margin 40.0
set gap 20.0

# Collect the macros of each type in name order
proc stg_macros {master_name count} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [[$inst getMaster] getName] eq $master_name } {
      lappend found $inst
    }
  }
  if { [llength $found] != $count } {
    error "expected $count instances of $master_name, found [llength $found]"
  }
  return [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $found]
}

proc stg_place {inst x y orientation} {
  puts "place [$inst getName] at $x $y $orientation"
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}

proc stg_width {inst} {
  return [expr {double([[$inst getMaster] getWidth]) / [[ord::get_db_tech] getDbUnitsPerMicron]}]
}

proc stg_height {inst} {
  return [expr {double([[$inst getMaster] getHeight]) / [[ord::get_db_tech] getDbUnitsPerMicron]}]
}

lassign [stg_macros RM_IHPSG13_1P_1024x32_c2_bm_bist 2] data_0 data_1
lassign [stg_macros RM_IHPSG13_1P_1024x8_c2_bm_bist 2] check_0 check_1
lassign [stg_macros RM_IHPSG13_2P_64x32_c2 2] tbuf_0 tbuf_1
set host [stg_macros RM_IHPSG13_2P_256x32_c2_bm_bist 1]

# Check that the top row fits
set row_width [expr {[stg_width $host] + 2 * [stg_width $data_0] + 2 * [stg_width $check_0] + 4 * $gap}]
if { $row_width + 2 * $margin > $core_right - $core_left } {
  error "top row of macros ($row_width um) does not fit the core"
}

# Put the host buffer in the top left corner, pins down
stg_place $host [expr {$core_left + $margin}] [expr {$core_top - $margin - [stg_height $host]}] R0

# Put the message RAM banks in the top right corner, check macros in the middle, pins down
set y [expr {$core_top - $margin - [stg_height $data_1]}]
set x [expr {$core_right - $margin - [stg_width $data_1]}]
stg_place $data_1 $x $y MY
set x [expr {$x - $gap - [stg_width $check_1]}]
stg_place $check_1 $x $y MY
set x [expr {$x - $gap - [stg_width $check_0]}]
stg_place $check_0 $x $y R0
set x [expr {$x - $gap - [stg_width $data_0]}]
stg_place $data_0 $x $y R0

# Put the transient buffers in the bottom corners, pins up
stg_place $tbuf_0 [expr {$core_left + $margin}] [expr {$core_bottom + $margin}] MX
stg_place $tbuf_1 [expr {$core_right - $margin - [stg_width $tbuf_1]}] [expr {$core_bottom + $margin}] MX
