# Slack of a placed design at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(PNR_STAGE)
set sdc [expr {[info exists ::env(PNR_SDC)] ? $::env(PNR_SDC) : "$stage.sdc"}]
set out $::env(REPORTS_DIR)
load_design $stage.odb $sdc
estimate_parasitics -placement

set slow WC

# Worst setup and hold path per clock, then the asynchronous checks
set summary [open $out/slack_$stage.txt w]
foreach group {clk tck asynchronous} {
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -path_group $group \
      -group_path_count 1 -sort_by_slack -corner $slow]
    set check [expr {$delay eq "max" ? "setup" : "hold"}]
    if {[llength $paths] == 0} {
      puts "slack: $stage $group $check no constrained path"
      puts $summary "$group $delay none"
      continue
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts [format "slack: %s %-12s %-5s %9.1f ps  %s -> %s" $stage $group $check $slack \
      $start $end]
    puts $summary "$group $delay $slack $start $end"
  }
}

# Worst clk setup path into a flop, as a latch that borrows time reports a slack of zero
set flop_paths [find_timing_paths -path_delay max -path_group clk -group_path_count 2000 \
  -endpoint_path_count 1 -sort_by_slack -corner $slow]
foreach path $flop_paths {
  set end [get_property $path endpoint]
  set cell [get_property [get_cells -of_objects $end] ref_name]
  if {![string match {DHL*} $cell] && ![string match {DLL*} $cell]} {
    set slack [get_property $path slack]
    puts [format "slack: %s %-12s %-5s %9.1f ps  %s -> %s" $stage clk_flops setup $slack \
      [get_full_name [get_property $path startpoint]] [get_full_name $end]]
    puts $summary "clk_flops max $slack [get_full_name [get_property $path startpoint]]\
      [get_full_name $end]"
    break
  }
}
close $summary

# Every failing endpoint, worst first, leaving out latches that borrow time at zero slack
set list_file [open $out/failing_$stage.txt w]
foreach delay {max min} {
  set check [expr {$delay eq "max" ? "setup" : "hold"}]
  set failing [find_timing_paths -path_delay $delay -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max -0.1 -sort_by_slack -corner $slow]
  foreach path $failing {
    puts $list_file [format "%-5s %9.1f %s -> %s" $check [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  puts "slack: $stage [llength $failing] failing $check endpoints at the slow corner"
}
close $list_file
puts "slack: failing endpoints listed in $out/failing_$stage.txt"
report_checks -path_delay min_max -group_path_count 10 -corner $slow \
  -fields {slew capacitance fanout} -format full_clock > $out/paths_$stage.txt
