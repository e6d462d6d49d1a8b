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
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
export CORE_MARGIN         = 2

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------

# Reset recovery and removal are timed from the clock tree on, because the
# reset nets are buffered by then
export PRE_CTS_TCL           = $(LRB_ROOT)/syn/pnr/reset_timing.tcl

# Slack per corner and unrouted nets, for syn/pnr/check_reports
export POST_FINAL_REPORT_TCL = $(LRB_ROOT)/syn/pnr/signoff_report.tcl
