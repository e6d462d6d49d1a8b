# =============================================================================
# lrb_top.sdc
# Clock, port delays and exceptions of lrb_top
# =============================================================================

# Times in ps, loads in fF, as in the ASAP7 libraries

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period       2083
set clk_port         clk_i
set setup_margin       40
set hold_margin        10

create_clock -name clk -period $clk_period [get_ports $clk_port]

# Margins only. Skew and latency come from the clock tree estimate of
# synthesis and from the built tree in layout. Hold sees no cycle-to-cycle
# jitter, so its margin is smaller.
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
set_clock_uncertainty -hold  $hold_margin  [get_clocks clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# The neighbouring blocks of the ASIC launch and capture on the same clock.
# Each side takes a fifth of the period at most, and a flop's clock-to-output
# at least.
set in_max   [expr {round(0.20 * $clk_period)}]
set in_min    30
set out_max  [expr {round(0.20 * $clk_period)}]
set out_min  -20
set in_drive  BUFx2_ASAP7_75t_R
set out_load   4.0

set data_inputs [all_inputs -no_clocks]

# I/O clock latency. The neighbours' flops hang on the same clock tree, so
# once it is built the port delays count from the clock at a register of
# this block (LRB_IO_REFERENCE, a register clock pin near the centre of the
# registers) instead of from the ideal edge. The latency of the I/O paths is
# then the tree's insertion delay at that pin, at each corner and for early
# and late paths alike (460 to 550 ps at WC in the second layout attempt),
# and a port path is timed flop to flop as in the ASIC. Before the tree the
# reference is the ideal clock, with no latency.
set io_reference ""
if {[info exists ::env(LRB_IO_REFERENCE)]} {
  set io_reference $::env(LRB_IO_REFERENCE)
}

if {$io_reference eq ""} {
  set_input_delay  -clock clk -max $in_max  $data_inputs
  set_input_delay  -clock clk -min $in_min  $data_inputs
  set_output_delay -clock clk -max $out_max [all_outputs]
  set_output_delay -clock clk -min $out_min [all_outputs]
} else {
  set reference_pin [get_pins $io_reference]
  set_input_delay  -clock clk -reference_pin $reference_pin -max $in_max  $data_inputs
  set_input_delay  -clock clk -reference_pin $reference_pin -min $in_min  $data_inputs
  set_output_delay -clock clk -reference_pin $reference_pin -max $out_max [all_outputs]
  set_output_delay -clock clk -reference_pin $reference_pin -min $out_min [all_outputs]
}

set_driving_cell -lib_cell $in_drive $data_inputs
set_load $out_load [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# Reset recovery and removal are not timed until the reset trees are built.
# Before placement rst_ni and the two synchronizer outputs each drive every
# flop of their domain through one unbuffered net, so their recovery slack
# would say nothing about the layout. Data pins that read a reset stay timed.
# Set LRB_RESET_TREE_BUILT=1 in the environment to time them after placement.
set reset_tree_built 0
if {[info exists ::env(LRB_RESET_TREE_BUILT)]} {
  set reset_tree_built $::env(LRB_RESET_TREE_BUILT)
}
if {!$reset_tree_built} {
  set_false_path -to [all_registers -async_pins]
}

# -----------------------------------------------------------------------------
# Design rules
# -----------------------------------------------------------------------------

set max_fanout 24
set_max_fanout $max_fanout [current_design]
