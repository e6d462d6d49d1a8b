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

# The macros that the RAM wrappers can select, as in syn/asap7.mk
LRB_MACROS                 = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
                             fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
                             fakeram7_64x256
LRB_MACRO_DIR              = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS     = $(foreach macro,$(LRB_MACROS),$(LRB_MACRO_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(LRB_MACROS),$(LRB_MACRO_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*

# Every signal pin of a register file lies on its left edge, on M4, so a
# narrow channel there leaves the router no room to reach them. The halo is
# wide across the pin edge and tight above and below.
export MACRO_PLACE_HALO    = 6 2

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

# The router stops after ten passes. Nearly all the violations left sit
# beside the M4 pins of the register files and fall by a few hundred a pass.
# A net left open stops the flow before its final report, and the count left
# is judged by syn/pnr/check_reports, so an unfinished route never passes.
export DETAILED_ROUTE_END_ITERATION = 10
export SKIP_ANTENNA_REPAIR_POST_DRT = 1

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------

# Reset recovery and removal are timed from the clock tree on, because the
# reset nets are buffered by then
export PRE_CTS_TCL           = $(LRB_ROOT)/syn/pnr/reset_timing.tcl

# Slack per corner and unrouted nets, for syn/pnr/check_reports
export POST_FINAL_REPORT_TCL = $(LRB_ROOT)/syn/pnr/signoff_report.tcl
