# Run by the OpenROAD flow before its pin placement (PRE_IO_PLACEMENT_TCL in syn/config.mk).
# For a unit whose settings give AXL_CLK_PIN_KEEPOUT (a number of tracks): the clock input
# clk_i is placed first, on the track of the vertical pin layer (IO_PLACER_V) nearest the
# middle of the top edge, and the pin placer is kept off that many tracks on either side of it
# (its -exclude region, added to PLACE_PINS_ARGS), so that no other pin lies beside the clock
# pin. The clock tree step routes the clock nets, the one from clk_i included, under a
# non-default rule of twice the minimum spacing (0.048 um on M5), and the net's wire ends on
# the pin: with a pin on the next track (0.024 um away) the detailed router reports a metal
# spacing violation between the two pins, which it cannot repair since pins do not move.
# The other pins keep the placer's own positions and spacing.

if {[info exists ::env(AXL_CLK_PIN_KEEPOUT)] && $::env(AXL_CLK_PIN_KEEPOUT) ne ""} {
  set block [ord::get_db_block]
  set layer [[ord::get_db_tech] findLayer [lindex $::env(IO_PLACER_V) 0]]
  set tracks [[$block findTrackGrid $layer] getGridX]
  set die [$block getDieArea]
  set dbu [expr {double([$block getDefUnits])}]
  set mid [expr {([$die xMin] + [$die xMax]) / 2}]
  set x [lindex $tracks 0]
  foreach t $tracks {
    if {abs($t - $mid) < abs($x - $mid)} {
      set x $t
    }
  }
  set pitch [$layer getPitch]
  set keepout [expr {($::env(AXL_CLK_PIN_KEEPOUT) + 0.5) * $pitch}]
  set x_um [expr {$x / $dbu}]
  place_pin -pin_name clk_i -layer [$layer getName] -force_to_die_boundary \
    -location [list $x_um [expr {[$die yMax] / $dbu}]]
  set region "top:[expr {($x - $keepout) / $dbu}]-[expr {($x + $keepout) / $dbu}]"
  set ::env(PLACE_PINS_ARGS) "[env_var_or_empty PLACE_PINS_ARGS] -exclude $region"
  puts "pnr_pins.tcl: clk_i at x $x_um um on the top edge, pins excluded from $region"
}
