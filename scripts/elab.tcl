# Elaborate the whole design and fail on latches, loops, undriven or multiply driven nets
set root $::env(STG_ROOT)
set files {}
set fh [open "$root/rtl/stg_ttcc.f" r]
foreach line [split [read $fh] "\n"] {
  set line [string trim [string map [list {${STG_ROOT}} $root] $line]]
  if {$line eq "" || [string match "+incdir+*" $line]} { continue }
  lappend files $line
}
close $fh
yosys read_slang -D SYNTHESIS --top stg_ttcc -I $root/rtl {*}$files
yosys hierarchy -check -top stg_ttcc
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
yosys check -assert -noinit
