# Timing of the synthesized netlist at the slow and fast corners, before placement
# Run by openroad. Environment: ND_LEFS, ND_SLOW_LIBS, ND_FAST_LIBS, ND_NETLIST,
# ND_TOP, ND_SDC, ND_OUT (folder for sta_slow.log and sta_fast.log)
#
# The netlist is buffered as the flow does it: the synthesis buffers are
# removed (floorplan step) and the fan-out, slew and capacitance repair runs
# (repair_design, after placement in the flow). A flop that selects a wide
# table read drives thousands of pins, and without buffers one such net alone
# shows tens of nanoseconds that no layout would keep. The synthesis buffers
# are chains of the smallest buffer, which add nanoseconds of their own. No
# wire parasitics exist before placement, so wires add no delay here.

foreach lef $::env(ND_LEFS) {
  read_lef $lef
}
define_corners slow fast
foreach lib $::env(ND_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(ND_FAST_LIBS) {
  read_liberty -corner fast $lib
}
read_verilog $::env(ND_NETLIST)
link_design $::env(ND_TOP)
read_sdc $::env(ND_SDC)
source [file join [file dirname [info script]] named_paths.tcl]

remove_buffers
repair_design -pre_placement

proc nd_ns {seconds} {
  return [format %.3f [expr {$seconds * 1e9}]]
}

foreach corner {slow fast} {
  set log [file join $::env(ND_OUT) sta_$corner.log]
  set out [open $log w]

  # worst slack per clock
  foreach check {max min} {
    set seen {}
    foreach path_end [find_timing_paths -corner $corner -path_delay $check -group_path_count 1 -sort_by_slack] {
      set clock [get_name [$path_end target_clk]]
      if {$clock in $seen} {
        continue
      }
      lappend seen $clock
      puts $out "nd_worst $corner $clock [expr {$check eq {max} ? {setup} : {hold}}] [nd_ns [$path_end slack]]"
    }
    foreach clock [all_clocks] {
      if {[get_name $clock] ni $seen} {
        puts $out "nd_worst $corner [get_name $clock] [expr {$check eq {max} ? {setup} : {hold}}] none"
      }
    }
  }

  foreach line [nd_named_paths $corner] {
    puts $out $line
  }

  # ten worst setup and hold paths
  foreach check {max min} {
    set listed {}
    foreach path_end [find_timing_paths -corner $corner -path_delay $check -group_path_count 20 -endpoint_path_count 1 -sort_by_slack] {
      set start [get_full_name [[[$path_end path] start_path] pin]]
      set end [get_full_name [$path_end pin]]
      if {[llength $listed] == 10 || "$start $end" in $listed} {
        continue
      }
      lappend listed "$start $end"
      puts $out "nd_path $corner $check [nd_ns [$path_end slack]] $start $end"
    }
  }
  close $out

  report_checks -corner $corner -path_delay max -format full -fields {fanout cap slew} >> $log
  report_checks -corner $corner -path_delay min -format full -fields {fanout cap slew} >> $log
}
