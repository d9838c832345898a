export DESIGN_NAME = wv_top
export PLATFORM = asap7
export FLOW_VARIANT = stripped

# netlist from synthesis and the SDC that synthesis reads
export SYNTH_NETLIST_FILES = $(WV_SYNTH_DIR)/wv_top.v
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

# routed-design checks
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../pnr_checks.tcl
