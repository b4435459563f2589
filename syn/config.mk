# ============================================================================
# config.mk : layout of cghn_top on ASAP7
# ============================================================================

# The make call gives CGHN_NETLIST and CGHN_SYN, the synthesized netlist and
# this folder.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME         = cghn_top
export DESIGN_NICKNAME     = cghn

export VERILOG_FILES       = $(CGHN_NETLIST)
export SYNTH_NETLIST_FILES = $(CGHN_NETLIST)
export SDC_FILE            = $(CGHN_SYN)/cghn.sdc

# Port delays count from the clock at this pin (cghn.sdc). The release
# register of the reset synchronizer stands for the neighbours' registers,
# because it is a single leaf of the tree with a fixed name in the layout
# netlist.
export CGHN_PORT_CLOCK_PIN = u_rst_sync/sync_release_q*/CLK

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

CGHN_MACROS                = fakeram7_256x256 fakeram_512x8 fakeregfile_64x64

export ADDITIONAL_LEFS     = $(CGHN_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS     = $(CGHN_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export MACRO_PLACE_HALO    = 6 6
export GDS_ALLOW_EMPTY     = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired with a margin, because the routed parasitics take a few
# picoseconds of the slack that repair left at the fast corner.
export HOLD_SLACK_MARGIN   = 20

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION    = 35
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60

# Reset paths are timed from placement on, once the reset net is buffered.
export POST_FLOORPLAN_TCL  = $(CGHN_SYN)/layout_reset.tcl

# Hold repair with a larger share of buffers after the clock tree
export POST_CTS_TCL        = $(CGHN_SYN)/layout_hold.tcl
