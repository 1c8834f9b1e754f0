# Hold buffers and buffer limit for the layout flow's hold repair, run by the flow before its
# clock tree and global routing steps (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL in syn/config.mk), the
# two steps whose timing repair fixes hold. The platform's cells not to use (DONT_USE_CELLS) include
# every cell named *xp*, and with them the library's hold buffers HB1xp67 to HB4xp67, so the
# repair builds each delay from x2 buffers of about 11 ps at the fast corner: with the minimum
# port delays of 0 a unit with many inputs into registers runs into the repair's buffer limit
# before its hold is met. For these two steps the list is replaced by the cells it names less
# the hold buffers (synthesis and the other steps keep the platform's list).
set hold_buffer_pattern HB*xp67_ASAP7_75t_*
set dont_use {}
foreach pattern $::env(DONT_USE_CELLS) {
  foreach cell [get_lib_cells -quiet $pattern] {
    set name [get_name $cell]
    if {![string match $hold_buffer_pattern $name] && [lsearch -exact $dont_use $name] < 0} {
      lappend dont_use $name
    }
  }
}
set hold_buffers [get_lib_cells -quiet $hold_buffer_pattern]
if {[llength $hold_buffers] == 0} {
  error "pnr_hold_cells.tcl: no hold buffer cells ($hold_buffer_pattern) in the libraries"
}
set ::env(DONT_USE_CELLS) $dont_use
unset_dont_use $hold_buffers
puts "pnr_hold_cells.tcl: hold buffers allowed:\
  [lsort -unique [lmap c $hold_buffers {get_name $c}]]"

# The repair's limit on added buffers (20% of the unit's cells by default) is raised to 100%: a
# unit whose registers take many input bits directly (a skid buffer's data, a command queue)
# needs several hold buffers per bit, one chain per register input, and the limit stopped the
# repair with hold unmet. The repair still stops when hold is met at both corners.
set ::hold_buffer_percent 100
if {[info procs axl_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper axl_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    axl_flow_repair_timing_helper {*}$args -max_buffer_percent $::hold_buffer_percent
  }
}
