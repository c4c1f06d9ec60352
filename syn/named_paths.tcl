# Worst recovery and removal check, and the worst path of each TAP crossing,
# one line each: nd_named CORNER NAME setup|hold SLACK, or none when no path
# is timed. Hold is cut between clk and tck, so the crossings have setup only.
proc nd_named_paths {corner} {
  set groups [list reset_release {max min} [list -path_group asynchronous]]
  if {[llength [get_clocks -quiet tck]] > 0} {
    lappend groups tap_request max [list -from [get_clocks tck] -to [get_clocks clk]]
    lappend groups tap_response max [list -from [get_clocks clk] -to [get_clocks tck]]
  }
  set lines {}
  foreach {name checks options} $groups {
    foreach check $checks {
      set ends [find_timing_paths -corner $corner -path_delay $check -group_path_count 1 {*}$options]
      set slack none
      if {[llength $ends] > 0} {
        set slack [format %.3f [sta::time_sta_ui [[lindex $ends 0] slack]]]
      }
      lappend lines "nd_named $corner $name [expr {$check eq {max} ? {setup} : {hold}}] $slack"
    }
  }
  return $lines
}
