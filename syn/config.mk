# =============================================================================
# config.mk : layout of one scheduler unit on ASAP7
# =============================================================================

# The layout make file sets LAYOUT_TOP, LAYOUT_NETLIST, LAYOUT_MACROS,
# LAYOUT_SYN_DIR, LAYOUT_LEF_DIR and LAYOUT_FIXED_MACROS for each unit, so one
# configuration serves every unit and gdb_top.

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME         = $(LAYOUT_TOP)
export DESIGN_NICKNAME     = $(LAYOUT_TOP)

export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE            = $(LAYOUT_SYN_DIR)/gdb_top.sdc

# -----------------------------------------------------------------------------
# Corners and macros
# -----------------------------------------------------------------------------

export LAYOUT_CORNERS      = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The port delays refer to a virtual clock that follows the built tree, and
# a neighbouring block sees its tree at the same corner as ours. In one
# timing mode that clock takes a single latency for both corners, so every
# port paid the gap between the slow and the fast tree as hold, about 250 ps
# in gdb_regs. The flow therefore loads the slow corner alone, and from
# global routing on a hook of the layout make file times each corner of
# LAYOUT_CORNERS in a mode of its own. The repair after clock tree synthesis
# would still see one mode, so the first timing repair is that of global
# routing.
export CORNERS             =
export CORNER              = WC
export SKIP_CTS_REPAIR_TIMING = 1

# A macro of LAYOUT_FIXED_MACROS takes the corrected abstract in
# LAYOUT_LEF_DIR and keeps the platform's Liberty view.
layout_lef = $(if $(filter $(1),$(LAYOUT_FIXED_MACROS)),$(LAYOUT_LEF_DIR),$(PLATFORM_DIR)/lef)/$(1).lef

export ADDITIONAL_LEFS     = $(foreach macro,$(LAYOUT_MACROS),$(call layout_lef,$(macro)))
export ADDITIONAL_LIBS     = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The SRAM macros have no layout of their own in the platform.
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION   ?= $(or $(LAYOUT_UTILIZATION),45)
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY      ?= $(or $(LAYOUT_DENSITY),0.60)

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# Repair aims a little past zero so that the routed parasitics, which differ
# from the placement estimate, do not bring a met path back below it.
export SETUP_SLACK_MARGIN  = 20
export HOLD_SLACK_MARGIN   = 20

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------

export POST_GLOBAL_ROUTE_TCL = $(LAYOUT_SYN_DIR)/layout_route_limits.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_SYN_DIR)/layout_report.tcl
