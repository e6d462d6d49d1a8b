# =============================================================================
# reset_timing.tcl
# Time reset recovery and removal from clock tree synthesis
# =============================================================================

# The constraints cut reset recovery and removal until the reset nets are
# buffered. Placement has built those trees, so the cut is taken back here
# and the repairs of this and later steps see the reset paths.
unset_path_exceptions -to [all_registers -async_pins]
puts "reset_timing: recovery and removal checks are timed"
