# ============================================================================
# signoff.tcl : slack by corner and routing state after layout
# ============================================================================

# Writes signoff.txt into the reports folder, one "name value" line each.

set report [open $::env(REPORTS_DIR)/signoff.txt w]

# ============================================================================
# Slack by corner
# ============================================================================

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $report "setup_$corner [format %.1f $setup]"
  puts $report "hold_$corner [format %.1f $hold]"
}

# ============================================================================
# Nets without wires
# ============================================================================

# A signal net with more than one pin must carry a routed wire.
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $report "unrouted_nets $open_nets"

# ============================================================================
# Macros
# ============================================================================

set placed_macros 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock] && [$inst isPlaced]} {
    incr placed_macros
  }
}
puts $report "macros $placed_macros"

close $report
