export DESIGN_NAME = wv_pf_top
export PLATFORM = asap7
export FLOW_VARIANT = correlator

# netlist from synthesis and the SDC that synthesis reads
export SYNTH_NETLIST_FILES = $(WV_SYNTH_DIR)/wv_pf_top.v
export SDC_FILE = $(dir $(DESIGN_CONFIG))../wv_top.sdc

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Timing repair works from estimated parasitics, so it aims at slack margins of
# about 2 % of the period for setup and 20 ps for hold to leave room for the routed
# and extracted layout.
export SETUP_SLACK_MARGIN = 50
export HOLD_SLACK_MARGIN = 20

# routed-design checks
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../pnr_checks.tcl
