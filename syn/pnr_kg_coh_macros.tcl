# The two state RAM banks side by side along the top of the core, pins facing
# down into the cells, 2 um below the core edge for the halo of their power
# grid. The placer moves each origin onto its own grid, so the second bank is
# requested just right of where the first one landed, to leave no row between
# them that the power grid cannot reach.
set core [ord::get_core_area]
set block [ord::get_db_block]
set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "RM_IHPSG13_1P_512x64_c2_bm_bist"} {
    lappend names [$inst getName]
  }
}
if {[llength $names] != 2} {
  error "kg_coh should hold two 512x64 state RAMs, found [llength $names]"
}
set x [expr {[lindex $core 0] + 1.25}]
foreach name [lsort $names] {
  set inst [$block findInst $name]
  set height [ord::dbu_to_microns [[$inst getMaster] getHeight]]
  set y [expr {[lindex $core 3] - $height - 2.06}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  set x [expr {[ord::dbu_to_microns [[$inst getBBox] xMax]] + 0.5}]
}
