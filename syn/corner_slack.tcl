# corner_slack corner delay: the worst slack of a check at one corner of the loaded design
# ("max" setup, "min" hold and removal), the number of violating endpoints and the start and
# end point of the worst path, as a list {slack violating start end}; slack "none" when no
# path is constrained. Sourced by syn/sta.tcl (make synth) and syn/pnr_corners.tcl (make pnr).
proc corner_slack {corner delay} {
  # The worst path of each path group, then the smallest slack of them. (A search's path
  # objects last only until the next search, so their figures are taken at once.)
  set slack ""
  set start -
  set end -
  foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
                  -endpoint_path_count 1 -sort_by_slack] {
    set path_slack [get_property $path slack]
    if {$slack eq "" || $path_slack < $slack} {
      set slack $path_slack
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
    }
  }
  if {$slack eq ""} {
    return [list none 0 - -]
  }
  set violating 0
  foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1000000 \
                  -endpoint_path_count 1 -slack_max 0] {
    if {[get_property $path slack] < 0} {
      incr violating
    }
  }
  return [list [format "%.1f" $slack] $violating $start $end]
}
