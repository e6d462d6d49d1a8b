# =============================================================================
# pnr_modules.tcl
# Keep the units' ports through layout
# =============================================================================

# Hook of laypnr after the netlist is read (POST_SYNTH_TCL). No step may give
# a unit module new ports or move logic across them, so that each unit of the
# routed netlist can be proven alone. It is stored in the design, so later
# steps keep it.
set_opt_config -keep_module_ports 1
puts "pnr_modules: module ports are kept"
