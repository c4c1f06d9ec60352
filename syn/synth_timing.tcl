# Timing of the synthesized netlist at one corner, before placement
# Environment: ND_LIBS, ND_NETLIST, ND_TOP, ND_SDC, ND_CORNER

foreach lib $::env(ND_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ND_NETLIST)
link_design $::env(ND_TOP)
read_sdc $::env(ND_SDC)

# Resets are not buffered before placement, so only data pins are timed.
set reset_pins [concat [get_pins -quiet -hierarchical */RESET_B] [get_pins -quiet -hierarchical */SET_B]]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}

# The synchronized resets also reach the D pins of the run-control flops that take the debug
# reset at a clock edge. Before placement each is one unbuffered net to every port, which
# gives microseconds of wire delay, so these paths are left to the timing after placement.
set reset_sync_out [get_cells -quiet -hierarchical *rst_n_out*]
if {[llength $reset_sync_out] > 0} {
  set_false_path -from $reset_sync_out
}

proc nd_ns {seconds} {
  return [format %.3f [expr {$seconds * 1e9}]]
}

# worst slack per clock
foreach check {max min} {
  set seen {}
  foreach path_end [find_timing_paths -path_delay $check -group_path_count 1 -sort_by_slack] {
    set clock [get_name [$path_end target_clk]]
    if {$clock in $seen} {
      continue
    }
    lappend seen $clock
    puts "nd_worst $::env(ND_CORNER) $clock [expr {$check eq {max} ? {setup} : {hold}}] [nd_ns [$path_end slack]]"
  }
  foreach clock [all_clocks] {
    if {[get_name $clock] ni $seen} {
      puts "nd_worst $::env(ND_CORNER) [get_name $clock] [expr {$check eq {max} ? {setup} : {hold}}] none"
    }
  }
}

# ten worst setup and hold paths
foreach check {max min} {
  set listed {}
  foreach path_end [find_timing_paths -path_delay $check -group_path_count 20 -endpoint_path_count 1 -sort_by_slack] {
    set start [get_full_name [[[$path_end path] start_path] pin]]
    set end [get_full_name [$path_end pin]]
    if {[llength $listed] == 10 || "$start $end" in $listed} {
      continue
    }
    lappend listed "$start $end"
    puts "nd_path $::env(ND_CORNER) $check [nd_ns [$path_end slack]] $start $end"
  }
}

report_checks -path_delay max -format full
report_checks -path_delay min -format full
