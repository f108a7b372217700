# The state RAM in the top left corner of the core, pins facing down into the
# cells, 2 um below the core edge for the halo of its power grid. The placer
# moves the origin onto its own grid.
set core [ord::get_core_area]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getName] eq "RM_IHPSG13_1P_512x64_c2_bm_bist"} {
    set height [ord::dbu_to_microns [$master getHeight]]
    set x [expr {[lindex $core 0] + 1.25}]
    set y [expr {[lindex $core 3] - $height - 2.06}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  }
}
