# =============================================================================
# synth.tcl
# Synthesis of one build at the slow corner
# =============================================================================

# gatesyn tools/synth.tcl OUT_DIR TOP FILELIST [+define+NAME ..]
# Settings come from the environment: SYN_CELL_LIBS, SYN_MACRO_LIBS,
# SYN_TECH_LEF, SYN_DONT_USE, SYN_SDC and SYN_THREADS.

if {[llength $argv] < 3} {
  puts stderr "usage: gatesyn synth.tcl OUT_DIR TOP FILELIST \[+define+NAME ..\]"
  exit 2
}
lassign $argv out_dir top filelist
set extra [lrange $argv 3 end]

foreach name {SYN_CELL_LIBS SYN_MACRO_LIBS SYN_SDC SYN_THREADS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
}

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

proc add_word {word sources_var defines_var} {
  upvar $sources_var sources
  upvar $defines_var defines
  if {[string match "+define+*" $word]} {
    foreach name [lrange [split $word "+"] 2 end] {
      if {$name ne ""} {
        lappend defines $name
      }
    }
  } elseif {[string match "+*" $word] || [string match "-*" $word]} {
    puts stderr "synth.tcl: file list word $word is not understood"
    exit 2
  } else {
    lappend sources $word
  }
}

# One word a line: a source, +define+NAME or -f LIST
proc read_filelist {path sources_var defines_var} {
  upvar $sources_var sources
  upvar $defines_var defines
  set handle [open $path r]
  set words [list]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      lappend words $word
    }
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_filelist [lindex $words $index] sources defines
    } else {
      add_word $word sources defines
    }
  }
}

set sources [list]
set defines [list]
read_filelist $filelist sources defines
foreach word $extra {
  add_word $word sources defines
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# Standard cells first, because the first library sets the time unit (ps)
foreach lib $::env(SYN_CELL_LIBS) {
  read_liberty $lib
}
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty $lib
}
if {[info exists ::env(SYN_DONT_USE)] && $::env(SYN_DONT_USE) ne ""} {
  set_dont_use $::env(SYN_DONT_USE)
}
if {[info exists ::env(SYN_TECH_LEF)] && $::env(SYN_TECH_LEF) ne ""} {
  read_lef -tech $::env(SYN_TECH_LEF)
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set rtl_options [list -top $top]
foreach name $defines {
  lappend rtl_options -define $name
}
read_rtl {*}$rtl_options $sources
set_thread_count $::env(SYN_THREADS)

# Fan-out trees are built here rather than left to layout. Without them the
# netlist timing below is dominated by bare nets of hundreds of pins (write
# data and addresses to every tile of a RAM).
#
# gatesyn builds to its layout estimate, but the netlist timing, which
# synth_check also judges, is up to about 240 ps slower on fan-out trees of
# small cells. The aim of 0.88 of the period covers that gap. The clock and
# margins of the constraints are unchanged.
set_layout_estimate -figures {pin_trees 4 hand_over 0 aim 0.88}
read_sdc $::env(SYN_SDC)

synthesize
write_netlist $out_dir/netlist.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

report_results                          > $out_dir/results.rpt
report_worst_slack -max -digits 1       > $out_dir/wns.rpt
report_tns -max -digits 1               > $out_dir/tns.rpt
report_checks -path_count 20 -digits 1  > $out_dir/paths.rpt
report_estimate -path_count 4           > $out_dir/estimate.rpt
report_cell_usage                       > $out_dir/cells.rpt
report_memories                         > $out_dir/memories.rpt
report_check_types                      > $out_dir/design_rules.rpt

# Every timed endpoint, one line each
report_checks -path_count 10000000 -format end -digits 1 > $out_dir/ends.rpt

# -----------------------------------------------------------------------------
# Worst path per unit
# -----------------------------------------------------------------------------

# A unit is the instance path of the endpoint down to two unit instances,
# with generate indexes folded, as in g_link[*].u_link_rx. Ports are a unit
# of their own.
proc unit_of {pin} {
  set path [lindex [split $pin "/"] 0]
  set parts [split $path "."]
  if {[llength $parts] == 1} {
    return "ports"
  }
  set unit [list]
  set pending [list]
  set depth 0
  foreach part [lrange $parts 0 end-1] {
    regsub -all {\[[0-9]+\]} $part {[*]} part
    if {[string match "u_*" $part]} {
      set unit [concat $unit $pending [list $part]]
      set pending [list]
      incr depth
      if {$depth == 2} {
        break
      }
    } else {
      lappend pending $part
    }
  }
  if {[llength $unit] == 0} {
    return "top"
  }
  return [join $unit "."]
}

set worst [dict create]
set handle [open $out_dir/ends.rpt r]
while {[gets $handle line] >= 0} {
  if {[regexp {^Endpoint (\S+), slack (\S+),} $line -> pin slack]} {
    set unit [unit_of $pin]
    if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 1]} {
      dict set worst $unit [list $pin $slack]
    }
  }
}
close $handle

set units_file $out_dir/units.rpt
set handle [open $units_file w]
close $handle
foreach unit [lsort [dict keys $worst]] {
  lassign [dict get $worst $unit] pin slack
  set handle [open $units_file a]
  puts $handle "Unit $unit"
  close $handle
  if {[string first "/" $pin] < 0} {
    set target [get_ports $pin]
  } else {
    set target [get_pins $pin]
  }
  report_checks -to $target -path_count 1 -digits 1 >> $units_file
}
