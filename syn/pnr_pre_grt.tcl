# Run by the OpenROAD flow before its global routing step (PRE_GLOBAL_ROUTE_TCL in
# syn/config.mk): the hold repair's cells and buffer limit of syn/pnr_hold_cells.tcl (the
# repair after global routing fixes hold too), then, for a unit whose settings give
# AXL_GRT_LAYER_ADJUSTMENT, the global router's capacity reduction of every routing layer
# in place of the platform's 0.25 set at the floorplan (the platform's FASTROUTE_TCL). The
# global router then counts that share of each layer's tracks as taken, a reserve for the
# detailed router; placement, which ran before, is unchanged by it.

source [file join [file dirname [info script]] pnr_hold_cells.tcl]

if {[info exists ::env(AXL_GRT_LAYER_ADJUSTMENT)] && $::env(AXL_GRT_LAYER_ADJUSTMENT) ne ""} {
  set layers $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
  set_global_routing_layer_adjustment $layers $::env(AXL_GRT_LAYER_ADJUSTMENT)
  puts "pnr_pre_grt.tcl: global routing layer adjustment $::env(AXL_GRT_LAYER_ADJUSTMENT)\
    on $layers"
}
