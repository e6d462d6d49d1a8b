# =============================================================================
# signoff_report.tcl
# Slack, routing and antenna state of the final layout
# =============================================================================

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set handle [open $report_file w]

proc section {handle title} {
  puts $handle "=== $title"
  flush $handle
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins and no wire was left unrouted. Nets
# whose pins all sit on one instance pin (tie cells abutting) are counted
# apart, because the router joins them without wire.
set block [ord::get_db_block]
set signal_nets 0
set unrouted [list]
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

section $handle "routing"
puts $handle "signal_nets [format %d $signal_nets]"
puts $handle "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 49] {
  puts $handle "unrouted $name"
}

# -----------------------------------------------------------------------------
# Antenna
# -----------------------------------------------------------------------------

# The checker measures only against the ratios of the technology and the gate
# areas of the library pins, and finds nothing where either is missing, so
# both are counted for check_reports to judge.
set rule_layers 0
foreach layer [[ord::get_db_tech] getLayers] {
  if {[$layer hasDefaultAntennaRule] || [$layer hasOxide2AntennaRule]} {
    incr rule_layers
  }
}
set gate_pins 0
foreach library [[ord::get_db] getLibs] {
  foreach master [$library getMasters] {
    foreach mterm [$master getMTerms] {
      if {[$mterm hasDefaultAntennaModel]} {
        incr gate_pins
      }
    }
  }
}

# A pin counts once, however many of its layers or ratios fail
set antenna_file $::env(REPORTS_DIR)/6_antenna.rpt
set violating_nets [check_antennas -report_file $antenna_file]
set violating_pins 0
set pin ""
set pin_counted 0
set antenna_report [open $antenna_file r]
while {[gets $antenna_report line] >= 0} {
  if {[regexp {^Net:} $line]} {
    set pin ""
  } elseif {[regexp {^\s*Pin:\s+(\S+)} $line -> pin]} {
    set pin_counted 0
  } elseif {[string match {*(VIOLATED)*} $line] && $pin ne "" && !$pin_counted} {
    incr violating_pins
    set pin_counted 1
  }
}
close $antenna_report

section $handle "antenna"
puts $handle "rule_layers $rule_layers"
puts $handle "gate_pins $gate_pins"
puts $handle "violating_nets $violating_nets"
puts $handle "violating_pins $violating_pins"

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------

set cells 0
set macros 0
set macro_area 0.0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP" \
              && [$master getType] ne "CORE_SPACER"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

section $handle "cells"
puts $handle "std_cells $cells"
puts $handle "macros $macros"
puts $handle [format "cell_area_um2 %.1f" $cell_area]
puts $handle [format "macro_area_um2 %.1f" $macro_area]
puts $handle [format "die_area_um2 %.1f" $die_area]
puts $handle [format "core_area_um2 %.1f" $core_area]

# -----------------------------------------------------------------------------
# Hold buffers
# -----------------------------------------------------------------------------

# Hold repair names its buffers holdN (inside a module, with its path). A hold buffer counts as an input's
# when a chain of buffers and inverters (cells of one input and one output)
# leads to it from an input port.
proc hold_buffer {inst} {
  return [regexp {(^|/)hold\d+$} [$inst getName]]
}

proc single_stage {inst} {
  set inputs 0
  set outputs 0
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    if {[$iterm isInputSignal]} {
      incr inputs
    } elseif {[$iterm isOutputSignal]} {
      incr outputs
    }
  }
  return [expr {$inputs == 1 && $outputs == 1}]
}

set hold_buffers 0
foreach inst [$block getInsts] {
  if {[hold_buffer $inst]} {
    incr hold_buffers
  }
}

set input_hold_buffers 0
set seen [dict create]
set nets [list]
foreach bterm [$block getBTerms] {
  if {[$bterm getIoType] eq "INPUT" && [$bterm getNet] ne "NULL" \
        && [[$bterm getNet] getSigType] eq "SIGNAL"} {
    lappend nets [$bterm getNet]
  }
}
while {[llength $nets] > 0} {
  set net [lindex $nets end]
  set nets [lrange $nets 0 end-1]
  foreach iterm [$net getITerms] {
    set inst [$iterm getInst]
    if {![$iterm isInputSignal] || [[$inst getMaster] isBlock] || ![single_stage $inst]} {
      continue
    }
    if {[dict exists $seen [$inst getName]]} {
      continue
    }
    dict set seen [$inst getName] 1
    if {[hold_buffer $inst]} {
      incr input_hold_buffers
    }
    foreach output [$inst getITerms] {
      if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
        lappend nets [$output getNet]
      }
    }
  }
}

section $handle "hold buffers"
puts $handle "hold_buffers $hold_buffers"
puts $handle "input_hold_buffers $input_hold_buffers"

# -----------------------------------------------------------------------------
# Port delay reference
# -----------------------------------------------------------------------------

# Written by syn/pnr/clock_tree_timing.tcl
section $handle "port reference"
set reference_file $::env(RESULTS_DIR)/io_reference.txt
if {[file exists $reference_file]} {
  set reference [open $reference_file r]
  puts $handle "reference_pin [string trim [read $reference]]"
  close $reference
} else {
  puts $handle "reference_pin none"
}
close $handle
foreach corner $::env(CORNERS) {
  set handle [open $report_file a]
  section $handle "clock latency $corner"
  close $handle
  report_clock_latency -corner $corner -digits 1 >> $report_file
}
set handle [open $report_file a]

# -----------------------------------------------------------------------------
# Clocks and unconstrained endpoints
# -----------------------------------------------------------------------------

section $handle "clocks"
foreach clock [all_clocks] {
  puts $handle [format "clock %s %.1f %s" [get_name $clock] [get_property $clock period] \
    [get_full_name [get_property $clock sources]]]
}

# The listing goes to the report, and the verdict is taken from a second run
section $handle "unconstrained endpoints"
close $handle
check_setup -unconstrained_endpoints -verbose >> $report_file
set handle [open $report_file a]
puts $handle "unconstrained_clean [check_setup -unconstrained_endpoints]"

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    section $handle "$check $corner"
    close $handle
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format full -digits 1 >> $report_file
    set handle [open $report_file a]
    section $handle "$check $corner failing"
    close $handle
    report_checks -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 30 -endpoint_path_count 1 -format full -digits 1 >> $report_file
    set handle [open $report_file a]
  }
}

section $handle "end"
close $handle
puts "signoff_report: $report_file"
