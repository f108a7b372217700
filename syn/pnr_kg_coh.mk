# kg_coh layout: a die as wide as its two state RAM banks side by side, which
# sit along the top of the core, with the cells and pins in the strip below
# them at about 35 % utilization
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1660 1000
export CORE_AREA = 20 20 1640 980
export MACRO_PLACEMENT_TCL = $(REPO_DIR)/syn/pnr_kg_coh_macros.tcl
export PLACE_PINS_ARGS = -exclude top:* -exclude left:750-1000 -exclude right:750-1000
# The routed wires made the hold of the state RAMs' data pins up to 0.43 ns
# worse, and the setup of dump_valid's fan-out tree into dump_q 0.45 ns
# worse, than the estimate after global routing, so the repairs keep 0.5 ns
# of hold and of setup slack. The hold repair then needs more buffers than
# the resizer's default limit of 20 % of the instances.
export HOLD_SLACK_MARGIN = 0.5
export SETUP_SLACK_MARGIN = 0.5
export REPAIR_BUFFER_PERCENT = 50
export PRE_CTS_TCL = $(REPO_DIR)/syn/pnr_hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO_DIR)/syn/pnr_hold_buffers.tcl
