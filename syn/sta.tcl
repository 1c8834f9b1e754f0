# Static timing of the synthesized axl_l2c netlist before placement, with the OpenSTA engine
# of OpenROAD: setup at the slow corner (WC), hold at the slow and the fast corner (BC).
#   openroad -no_init -exit syn/sta.tcl
# Environment: AXL_LIBS and AXL_LIBS_BC (Liberty files of the slow and the fast corner,
# standard cells and macros), AXL_ODB (the flow's synthesis database, netlist with the platform
# LEF), AXL_DONT_USE (the flow's cells not to use), AXL_SDC, AXL_REPORT (summary report written
# here, read by syn/synth_report.py) and AXL_PATHS (full reports of the worst paths, for reading
# by hand).
# The synthesized netlist carries the buffer chains of the technology mapper (a chain of
# buffers of ten loads each on a net of many loads) and leaves nets into macro pins unbuffered;
# timed as it is, those nets, not the logic, set the slack. The flow removes those buffers in
# its floorplan step and repairs slew, capacitance and fanout before and after placement; the
# same two commands run here before timing (no gate is resized for timing). Clocks are ideal
# and nets have no wire load until placement. Reset nets are not buffered until placement, so
# recovery and removal checks (asynchronous reset pins) are not timed here: only data pins are.

source [file join [file dirname [info script]] corner_slack.tcl]

define_corners WC BC
foreach lib $env(AXL_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $env(AXL_LIBS_BC) {
  read_liberty -corner BC $lib
}
read_db $env(AXL_ODB)
read_sdc $env(AXL_SDC)
set_dont_use $env(AXL_DONT_USE)
set sta_recovery_removal_checks_enabled 0
remove_buffers
repair_design -pre_placement

set rpt [open $env(AXL_REPORT) w]
set worst_count 20

proc fmt_ps {value} {
  return [format "%.1f" $value]
}

# Clocks of the constraints
puts $rpt "#SECTION clocks"
foreach clk [all_clocks] {
  puts $rpt "[get_name $clk] [fmt_ps [get_property $clk period]]"
}

# Worst setup slack of each path group (a group per clock, plus the path-delay group of the
# maximum-delay constraints); a group without a constrained path is reported as such.
puts $rpt "#SECTION group_slack"
foreach group [sta::path_group_names] {
  set paths [find_timing_paths -path_group [list $group] -path_delay max -group_path_count 1 \
               -corner WC]
  if {[llength $paths] == 0} {
    puts $rpt "[string map {{ } _} $group] none"
    continue
  }
  set path [lindex $paths 0]
  puts $rpt "[string map {{ } _} $group] [fmt_ps [get_property $path slack]]"
}

# Number of violating endpoints per group
puts $rpt "#SECTION violations"
foreach group [sta::path_group_names] {
  set paths [find_timing_paths -path_group [list $group] -path_delay max -group_path_count 100000 \
               -endpoint_path_count 1 -slack_max 0 -corner WC]
  puts $rpt "[string map {{ } _} $group] [llength $paths]"
}

# The worst setup paths over all groups, one per endpoint
puts $rpt "#SECTION worst_paths"
# (find_timing_paths takes the count per path group: the union is sorted and cut to the count)
proc path_slack_cmp {a b} {
  set sa [get_property $a slack]
  set sb [get_property $b slack]
  return [expr {$sa < $sb ? -1 : ($sa > $sb ? 1 : 0)}]
}
set paths [find_timing_paths -path_delay max -group_path_count $worst_count \
             -endpoint_path_count 1 -sort_by_slack -corner WC]
set paths [lrange [lsort -command path_slack_cmp $paths] 0 [expr {$worst_count - 1}]]
set rank 0
foreach path $paths {
  incr rank
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set sclk [get_property $path startpoint_clock]
  set eclk [get_property $path endpoint_clock]
  set sname [expr {$sclk eq "" ? "-" : [get_name $sclk]}]
  set ename [expr {$eclk eq "" ? "-" : [get_name $eclk]}]
  puts $rpt "$rank [fmt_ps [get_property $path slack]] $sname $ename $start $end"
}

# Paths between the two clock domains: only the handshake data paths (maximum-delay
# constraints) may appear; anything else is a crossing outside the common cells.
puts $rpt "#SECTION crossings"
# The handshake data registers, selected as in the constraints (the flow names a register after
# the net it drives: data_q drives dst_data_o)
set cdc_data [dict create]
foreach cell [get_cells -quiet -hierarchical {*u_cdc_req*data* *u_cdc_rsp*data*}] {
  dict set cdc_data [get_full_name $cell] 1
}
set clock_pairs {}
if {[llength [get_clocks -quiet pclk]] > 0} {
  set clock_pairs {clk pclk pclk clk}
}
foreach {from to} $clock_pairs {
  set paths [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
               -group_path_count 100000 -endpoint_path_count 1 -corner WC]
  set timed 0
  set other 0
  set worst "none"
  foreach path $paths {
    incr timed
    set slack [get_property $path slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
    set start_cell [get_cells -quiet -of_objects [get_property $path startpoint]]
    if {$start_cell eq "" || ![dict exists $cdc_data [get_full_name $start_cell]]} {
      incr other
    }
  }
  # (the maximum-delay paths are reported in the group of their endpoint's clock)
  puts $rpt "$from $to $timed $other [expr {$worst eq "none" ? "none" : [fmt_ps $worst]}]"
}

# Hold at each corner, before any hold repair (the layout flow inserts hold buffers after its
# clock tree; here the clocks are ideal): worst slack, violating endpoints and the worst path,
# "<corner> <slack|none> <violating endpoints> <start point> <end point>"
puts $rpt "#SECTION hold"
foreach corner {WC BC} {
  puts $rpt "$corner [join [corner_slack $corner min]]"
}

# Constraint completeness: unclocked registers, unconstrained endpoints, loops
puts $rpt "#SECTION checks"
# (check_setup warns "There is/are N unconstrained endpoint(s)." and prints nothing when there
# are none)
with_output_to_variable setup_check {
  check_setup -unconstrained_endpoints
}
set unconstrained 0
regexp {There (?:is|are) ([0-9]+) unconstrained endpoint} $setup_check -> unconstrained
puts $rpt "unconstrained_endpoints $unconstrained"

# Cell and macro counts of the netlist
puts $rpt "#SECTION cells"
set cells [get_cells *]
set macros [get_cells -quiet -filter "ref_name =~ fake*" *]
puts $rpt "cells [llength $cells]"
puts $rpt "macros [llength $macros]"
set kinds [dict create]
foreach cell $macros {
  dict incr kinds [get_property [get_lib_cells -of_objects $cell] name]
}
dict for {kind count} $kinds {
  puts $rpt "macro $kind $count"
}
puts $rpt "#END"
close $rpt

# Full reports of the worst paths for reading by hand
report_checks -path_delay max -group_path_count $worst_count -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout cap slew input_pins} -digits 1 -corner WC > $env(AXL_PATHS)
# The violating endpoints, one line each (start and end of a family of paths are read from
# the full reports above and from these names)
report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 -slack_max 0 \
  -format end -digits 1 -corner WC >> $env(AXL_PATHS)
# The worst hold paths of each corner
foreach corner {WC BC} {
  report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -sort_by_slack \
    -fields {fanout cap slew input_pins} -digits 1 -corner $corner >> $env(AXL_PATHS)
}
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $env(AXL_PATHS)
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops \
  >> $env(AXL_PATHS)
