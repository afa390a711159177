# Layout summary by corner

set summary_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set summary [open $summary_file w]

# Report slack at each corner
foreach corner $::env(CORNERS) {
  set setup_ws [worst_slack -max -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_ws [worst_slack -min -corner $corner]
  set hold_tns [total_negative_slack -min -corner $corner]
  puts $summary [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" \
    $corner $setup_ws $setup_tns $hold_ws $hold_tns]
}

# Count routed signal nets
# A net with fewer than two pins needs no wire.
set block [ord::get_db_block]
set needed 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} { continue }
  incr needed
  if {[$net getWire] ne "NULL"} { incr routed }
}
puts $summary "nets routed $routed needed $needed"

# Sum cell and macro area
# Fill, tap and end cells are left out.
set dbu [$block getDefUnits]
set cell_area 0.0
set macro_area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} { continue }
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
    incr macros
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $summary [format "area cells %.1f macros %.1f macro_count %d" $cell_area $macro_area $macros]
close $summary
puts "Corner summary written to $summary_file"
