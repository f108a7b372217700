# kg_coh layout: a square core sized for about 40 % utilization by the cells
# and the state RAM, with the RAM in the top left corner
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1140 1140
export CORE_AREA = 20 20 1120 1120
export MACRO_PLACEMENT_TCL = $(REPO_DIR)/syn/pnr_kg_coh_macros.tcl
export PLACE_PINS_ARGS = -exclude top:0-830 -exclude left:900-1140
