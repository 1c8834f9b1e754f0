# Run by the OpenROAD flow before its macro placement (PRE_MACRO_PLACE_TCL in syn/config.mk).
# For a unit whose settings give AXL_MACRO_EDGE_MARGIN (um): the macro placer's fence
# (RTLMP_FENCE_*) is the core area less that margin on every side, so that no RAM macro lies
# along a die edge. The pins sit on the edges, and the port buffers that the flow puts next to
# them need standard cell rows there; between two macros on an edge (each with its halo) the
# channel is too narrow for them.

if {[info exists ::env(AXL_MACRO_EDGE_MARGIN)] && $::env(AXL_MACRO_EDGE_MARGIN) ne ""} {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set dbu [expr {double([$block getDefUnits])}]
  set margin $::env(AXL_MACRO_EDGE_MARGIN)
  set ::env(RTLMP_FENCE_LX) [expr {[$core xMin] / $dbu + $margin}]
  set ::env(RTLMP_FENCE_LY) [expr {[$core yMin] / $dbu + $margin}]
  set ::env(RTLMP_FENCE_UX) [expr {[$core xMax] / $dbu - $margin}]
  set ::env(RTLMP_FENCE_UY) [expr {[$core yMax] / $dbu - $margin}]
  puts "pnr_macro_fence.tcl: macro fence ($::env(RTLMP_FENCE_LX), $::env(RTLMP_FENCE_LY))\
    to ($::env(RTLMP_FENCE_UX), $::env(RTLMP_FENCE_UY)) um"
}
