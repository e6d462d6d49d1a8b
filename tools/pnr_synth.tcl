# =============================================================================
# pnr_synth.tcl
# Synthesis of one build for layout and equivalence
# =============================================================================

# gatesyn tools/pnr_synth.tcl OUT_DIR TOP FILELIST [+define+NAME ..]
# Settings come from the environment: SYN_CELL_LIBS, SYN_MACRO_LIBS,
# SYN_TECH_LEF, SYN_DONT_USE, SYN_SDC and SYN_THREADS.

if {[llength $argv] < 3} {
  puts stderr "usage: gatesyn pnr_synth.tcl OUT_DIR TOP FILELIST \[+define+NAME ..\]"
  exit 2
}
lassign $argv out_dir top filelist
set extra [lrange $argv 3 end]

foreach name {SYN_CELL_LIBS SYN_MACRO_LIBS SYN_SDC SYN_THREADS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "pnr_synth.tcl: $name is not set"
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
    puts stderr "pnr_synth.tcl: file list word $word is not understood"
    exit 2
  } else {
    lappend sources $word
  }
}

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

# Units keep their borders, names and ports, so that each can be proven
# alone and the top as their wiring
if {[info exists ::env(SYN_UNITS)] && $::env(SYN_UNITS) ne ""} {
  set_keep_hierarchy -ports $::env(SYN_UNITS)
  set handle [open $out_dir/units.txt w]
  puts $handle [join $::env(SYN_UNITS) "\n"]
  close $handle
}

set rtl_options [list -top $top]
foreach name $defines {
  lappend rtl_options -define $name
}
read_rtl {*}$rtl_options $sources
set_thread_count $::env(SYN_THREADS)

# Registers keep the polarity of the source, so that the equivalence job
# can pair them with the reference.
set_design_rules -same_polarity

# The router's flow buffers high fan-out nets itself
set_layout_estimate -figures {hand_over 0.1}
read_sdc $::env(SYN_SDC)

write_reference -findings $out_dir/reference.findings $out_dir/reference.v

synthesize -stages $out_dir/stages
write_netlist $out_dir/netlist.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

report_results                          > $out_dir/results.rpt
report_checks -path_count 10 -digits 1  > $out_dir/paths.rpt
report_estimate -path_count 4           > $out_dir/estimate.rpt
report_cell_usage                       > $out_dir/cells.rpt
report_memories                         > $out_dir/memories.rpt
