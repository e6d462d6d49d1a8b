# =============================================================================
# common.mk
# Layout settings shared by both reduced builds
# =============================================================================

# LRB_ROOT, LRB_NETLIST and LRB_BUILD come from the pnr target of the Makefile

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME         = lrb_top
export DESIGN_NICKNAME     = $(LRB_BUILD)

# The netlist comes from synthesis ahead of the flow
export SYNTH_NETLIST_FILES = $(LRB_NETLIST)
export VERILOG_FILES       = $(LRB_NETLIST)
export SDC_FILE            = $(LRB_ROOT)/syn/lrb_top.sdc

# The units that synthesis kept stay modules in the layout, so that the
# routed netlist can be proven unit by unit
export OPENROAD_HIERARCHICAL = 1

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------

# The macros that the RAM wrappers can select, as in syn/asap7.mk. Both keep
# their M4 power rails 72 nm off the signal pins, the spacing that such wide
# metal needs to any other M4 shape, so the flow reads the platform's own
# abstracts.
LRB_MACROS                 = fakeregfile_64x64 fakeregfile_32x46
LRB_MACRO_DIR              = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LIBS     = $(foreach macro,$(LRB_MACROS),$(LRB_MACRO_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS     = $(foreach macro,$(LRB_MACROS),$(LRB_MACRO_DIR)/lef/$(macro).lef)
export GDS_ALLOW_EMPTY     = fake.*

# Every signal pin of a register file lies on its left edge, on M4, so a
# narrow channel there leaves the router no room to reach them. The halo is
# wide across the pin edge and tight above and below. The placer turns the
# pin edge towards the cells.
export MACRO_PLACE_HALO    = 6 2

# Pins on their M4 tracks
export POST_MACRO_PLACE_TCL = $(LRB_ROOT)/syn/pnr/macro_snap.tcl

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION    = 32
export PLACE_DENSITY       = 0.50
export CORE_MARGIN         = 2

# -----------------------------------------------------------------------------
# Repair and routing
# -----------------------------------------------------------------------------

# Setup repair after placement and clock tree synthesis works on the worst
# 5 % of failing endpoints only. With all of them it took 15 to 20 minutes on
# 300,000 cells.
export TNS_END_PERCENT              = 5

# Hold repair after the clock tree and after global route pads every end to
# 30 ps of hold slack, in ps as the libraries. The repair times each end at
# both corners and pads it at the worse, which is BC for hold. The routed
# slack at BC falls below the estimate of global route, most at the data pins
# of the page-bank register files. A margin of 50 ps left over 20 ps routed
# but took 51,606 hold buffers in RoIB-D against 5,929 at 30 ps, so 30 ps is
# kept and the routed margin is listed as a weakness.
export HOLD_SLACK_MARGIN            = 30

# The router stops after ten passes, a bound on its run time. A net left
# open stops the flow before its final report, and the count left is judged
# by syn/pnr/check_reports, so an unfinished route never passes.
export DETAILED_ROUTE_END_ITERATION = 10

# Antenna repair after routing is skipped because the platform gives no
# antenna ratio on any layer, no gate area on any pin and no diode cell, so
# the repair has nothing to find and nothing to insert. The antenna check of
# the final layout counts the rules, and make pnr-antenna fails while there
# are none.
export SKIP_ANTENNA_REPAIR_POST_DRT = 1

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------

# Reset recovery and removal are timed from the clock tree on, because the
# reset nets are buffered by then, and the port delays count from the clock
# at a register of the tree (syn/lrb_top.sdc)
export PRE_CTS_TCL           = $(LRB_ROOT)/syn/pnr/clock_tree_timing.tcl
export LRB_SDC_FILE          = $(SDC_FILE)

# Slack per corner, unrouted nets and antennas, for syn/pnr/check_reports
export POST_FINAL_REPORT_TCL = $(LRB_ROOT)/syn/pnr/signoff_report.tcl
