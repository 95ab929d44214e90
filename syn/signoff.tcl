# ============================================================================
# signoff.tcl : slack, constraint gaps and routing state after layout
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
# Constraints
# ============================================================================

# The pins of each check go to constraints.rpt. A count that disagrees with
# the pins listed or with the result of check_setup is written as "unparsed",
# which fails the run.
proc count_unconstrained {check path} {
  set clean [check_setup -verbose $check > $path.part]
  set channel [open $path.part r]
  set lines [split [string trimright [read $channel]] \n]
  close $channel
  file delete $path.part

  set warned 0
  set listed 0
  set unread 0
  foreach line $lines {
    if {[regexp {^Warning: There (?:is|are) ([0-9]+) } $line -> count]} {
      incr warned $count
    } elseif {[regexp {^  \S} $line]} {
      incr listed
    } elseif {[string trim $line] ne ""} {
      incr unread
    }
  }

  set channel [open $path a]
  puts $channel "# $check"
  foreach line $lines {
    puts $channel $line
  }
  close $channel

  if {$unread > 0 || $warned != $listed || $clean != ($warned == 0)} {
    return unparsed
  }
  return $warned
}

set constraints $::env(REPORTS_DIR)/constraints.rpt
close [open $constraints w]
puts $report "inputs_without_delay [count_unconstrained -no_input_delay $constraints]"
puts $report "outputs_without_delay [count_unconstrained -no_output_delay $constraints]"
puts $report "unconstrained_endpoints [count_unconstrained -unconstrained_endpoints $constraints]"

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
