# =============================================================================
# clock_tree_timing.tcl
# Reset and port timing from clock tree synthesis on
# =============================================================================

# The constraints cut reset recovery and removal until the reset nets are
# buffered. Placement has built those trees, so the cut is taken back here
# and the repairs of this and later steps see the reset paths.
unset_path_exceptions -to [all_registers -async_pins]
set ::env(LRB_RESET_TREE_BUILT) 1
puts "clock_tree_timing: recovery and removal checks are timed"

# -----------------------------------------------------------------------------
# Reference register of the port delays
# -----------------------------------------------------------------------------

# The register nearest the centre of all registers stands for a neighbour's
# flop. The constraints are read again with it, so the port delays count
# from its clock pin once the tree is built.
set block [ord::get_db_block]
set registers [list]
set sum_x 0.0
set sum_y 0.0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isSequential] || [[$inst getMaster] isBlock]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[$iterm isClocked]} {
      lassign [$inst getLocation] x y
      lappend registers [list $inst [[$iterm getMTerm] getName] $x $y]
      set sum_x [expr {$sum_x + $x}]
      set sum_y [expr {$sum_y + $y}]
      break
    }
  }
}
if {[llength $registers] == 0} {
  error "clock_tree_timing: no register with a clock pin"
}

set centre_x [expr {$sum_x / [llength $registers]}]
set centre_y [expr {$sum_y / [llength $registers]}]
set nearest ""
set nearest_distance 0.0
foreach register $registers {
  lassign $register inst pin x y
  set distance [expr {hypot($x - $centre_x, $y - $centre_y)}]
  if {$nearest eq "" || $distance < $nearest_distance} {
    set nearest "[$inst getName]/$pin"
    set nearest_distance $distance
  }
}

set ::env(LRB_IO_REFERENCE) $nearest
source $::env(LRB_SDC_FILE)
puts "clock_tree_timing: port delays count from the clock at $nearest"

set handle [open $::env(RESULTS_DIR)/io_reference.txt w]
puts $handle $nearest
close $handle
