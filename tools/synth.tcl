# ============================================================================
# synth.tcl : gatesyn synthesis of one build
# ============================================================================

# Run as: gatesyn tools/synth.tcl name=value ..
# Names: top, sources (files and .f lists), sdc, out, libs, dont_use, clocks,
# memory_bits, threads, hierarchy (flat or units).

# ============================================================================
# Arguments
# ============================================================================

array set option {dont_use {} memory_bits 4096 threads 1 hierarchy flat}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: argument '$word' is not name=value"
  }
  set option([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach name {top sources sdc out libs clocks} {
  if {![info exists option($name)] || $option($name) eq ""} {
    error "synth.tcl: $name= is missing"
  }
}
set top $option(top)
set out $option(out)
if {$option(hierarchy) ni {flat units}} {
  error "synth.tcl: hierarchy=$option(hierarchy) is neither flat nor units"
}

# File list: one path a line, with // and # comments, nested -f lists and
# +define+ and +incdir+ words
set defines {}
set includes {}
proc read_file_list {path} {
  global defines includes
  set channel [open $path r]
  set files {}
  foreach line [split [read $channel] \n] {
    regsub {(//|#).*$} $line {} line
    foreach word $line {
      if {[regexp {^-[fF]$} $word]} {
        set nested 1
      } elseif {[info exists nested]} {
        unset nested
        lappend files {*}[read_file_list $word]
      } elseif {[string match +define+* $word]} {
        lappend defines {*}[lrange [split $word +] 2 end]
      } elseif {[string match +incdir+* $word]} {
        lappend includes {*}[lrange [split $word +] 2 end]
      } elseif {[string match {[-+]*} $word]} {
        error "synth.tcl: $path: option $word is not taken in a file list"
      } else {
        lappend files $word
      }
    }
  }
  close $channel
  return $files
}

# ============================================================================
# Libraries and rules
# ============================================================================

foreach lib $option(libs) {
  read_liberty $lib
}
if {[llength $option(dont_use)] > 0} {
  set_dont_use $option(dont_use)
}

set_thread_count $option(threads)
set_memory_limit $option(memory_bits)

# Registers keep the polarity of the text, so the netlist can be proved
# register by register.
set_design_rules -same_polarity

# A units run keeps every module as a group of cells for the cell report by
# unit, but optimises across the borders, so its total stays near the flat
# one. Its netlist is for counting only.
if {$option(hierarchy) eq "units"} {
  set_keep_hierarchy -all -across
}

# ============================================================================
# Design and constraints
# ============================================================================

set files {}
foreach source $option(sources) {
  if {[file extension $source] eq ".f"} {
    lappend files {*}[read_file_list $source]
  } else {
    lappend files $source
  }
}
set options {}
foreach define [lsearch -all -inline -not $defines {}] {
  lappend options -define $define
}
foreach include [lsearch -all -inline -not $includes {}] {
  lappend options -include $include
}
read_rtl -top $top {*}$options {*}$files
read_sdc $option(sdc)

# ============================================================================
# Synthesis
# ============================================================================

synthesize -stages $out/stages

# ============================================================================
# Reports
# ============================================================================

report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/limits.rpt
foreach clock $option(clocks) {
  report_checks -to [get_clocks $clock] -path_count 10 > $out/paths_$clock.rpt
  report_checks -to [get_clocks $clock] -path_count 10 -format end > $out/ends_$clock.rpt
}

write_netlist $out/$top.v

# ============================================================================
# Untimed ports and registers
# ============================================================================

# gatesyn has no check_timing, and an unknown check_ command only warns, so
# the ports are judged by their own slack. A port bit with a path but no
# slack has no delay on a clock, whatever its width (SDC-006 tells only of
# four bits or more). Unread inputs and constant outputs have no path, and
# hold is not timed here, so these are left to the check after layout.
proc untimed_ports {ports} {
  set untimed {}
  foreach port $ports {
    if {[get_property $port slack_max] >= 1e30} {
      lappend untimed $port
    }
  }
  return $untimed
}

# A query of one port took about 1.5 ms on the 120,000 port bits of the full
# build, so the list is queried whole and halved only where a path is found.
proc with_paths {ports direction} {
  if {[llength $ports] == 0} {
    return {}
  }
  if {$direction eq "input"} {
    set found [get_fanout -from $ports -endpoints_only]
  } else {
    set found [get_fanin -to $ports -startpoints_only]
  }
  if {[llength $found] == 0} {
    return {}
  }
  if {[llength $ports] == 1} {
    return $ports
  }
  set half [expr {[llength $ports] / 2}]
  return [concat [with_paths [lrange $ports 0 [expr {$half - 1}]] $direction] \
                 [with_paths [lrange $ports $half end] $direction]]
}

set untimed {}
foreach port [with_paths [untimed_ports [all_inputs -no_clocks]] input] {
  lappend untimed "input [get_full_name $port]"
}
foreach port [with_paths [untimed_ports [all_outputs]] output] {
  lappend untimed "output [get_full_name $port]"
}

set clocked {}
foreach clock [all_clocks] {
  foreach cell [all_registers -cells -clock $clock] {
    dict set clocked [get_full_name $cell] 1
  }
}
foreach cell [all_registers -cells] {
  if {![dict exists $clocked [get_full_name $cell]]} {
    lappend untimed "register [get_full_name $cell]"
  }
}

set channel [open $out/unconstrained.rpt w]
foreach line $untimed {
  puts $channel $line
}
close $channel

# ============================================================================
# Summary
# ============================================================================

# One "name value" line each, read by the Makefile. A figure that cannot be
# found is written as "unparsed", which fails the check there.
proc find_figure {path pattern} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  if {[regexp -line $pattern $text -> value]} {
    return $value
  }
  return unparsed
}

set number {(-?[0-9]+(?:\.[0-9]+)?)}
set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "cells [find_figure $out/results.rpt "^cells $number\$"]"
puts $summary "registers [find_figure $out/results.rpt "^registers $number\$"]"
puts $summary "area [find_figure $out/results.rpt "^area $number\$"]"
puts $summary "unconstrained [llength $untimed]"
foreach clock $option(clocks) {
  puts $summary "slack_$clock [find_figure $out/ends_$clock.rpt "^Endpoint .*, slack $number"]"
}
close $summary
