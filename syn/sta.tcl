# Slow-corner timing of the mapped netlist

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_DIR)
set script_dir [file dirname [info script]]

# Libraries, netlist and constraints
puts "sta: reading libraries"
suppress_msg 1212
foreach lib [lsort [glob $out/lib/*.lib]] {
  read_liberty $lib
}
puts "sta: reading $out/$top.v"
read_verilog $out/$top.v
link_design $top
read_sdc $script_dir/wm_mbist.sdc

# Clocks stay ideal, and reset pins and paths through the core reset are left
# out before placement, because clock and reset nets are not yet buffered
set sta_recovery_removal_checks_enabled 0
set core_reset [get_pins -quiet u_core/u_rst_sync/srst_n]
if {[llength $core_reset] != 1} {
  error "sta: core reset synchronizer output u_core/u_rst_sync/srst_n not found"
}
set_false_path -through $core_reset

# Constraint checks
puts "sta: checking constraints"
check_setup -verbose -no_input_delay -no_output_delay -multiple_clock \
  -no_clock -unconstrained_endpoints -loops > $out/sta_check.txt
set check_file [open $out/sta_check.txt]
set check_text [string trim [read $check_file]]
close $check_file
set check_lines [expr {$check_text eq "" ? 0 : [llength [split $check_text "\n"]]}]
if {$check_lines > 0} {
  puts "sta: constraint check findings, see $out/sta_check.txt"
  puts [join [lrange [split $check_text "\n"] 0 19] "\n"]
}

# Full reports
puts "sta: writing path reports to $out"
report_checks -path_delay max -group_path_count 5 -format full_clock \
  -fields {slew capacitance fanout} > $out/sta_setup.txt
report_checks -path_delay min -group_path_count 5 -format full_clock \
  > $out/sta_hold.txt

# Largest fanout on the worst setup path of each clock
set report_file [open $out/sta_setup.txt]
set group ""
array set largest_fanout {}
foreach line [split [read $report_file] "\n"] {
  if {[regexp {^Path Group: (\S+)} $line -> name]} {
    set group [expr {[info exists largest_fanout($name)] ? "" : $name}]
    if {$group ne ""} {
      set largest_fanout($group) 0
    }
  } elseif {[regexp {data arrival time} $line]} {
    set group ""
  } elseif {$group ne "" && [regexp {^\s+(\d+)\s+[\d.]+\s+[\d.]+} $line -> fanout]} {
    if {$fanout > $largest_fanout($group)} {
      set largest_fanout($group) $fanout
    }
  }
}
close $report_file

# Worst setup and hold path per clock
set summary [open $out/sta_summary.txt w]
puts $summary "check $check_lines"
foreach clock {clk tck} {
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -path_group $clock \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "sta: $clock $delay no constrained path"
      puts $summary "$clock $delay none"
      continue
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts [format "sta: %-3s %s slack %8.1f ps  %s -> %s" $clock \
      [expr {$delay eq "max" ? "setup" : "hold "}] $slack $start $end]
    puts $summary "$clock $delay $slack $start $end"
    if {$delay eq "max" && [info exists largest_fanout($clock)]} {
      puts "sta: $clock largest fanout on that path $largest_fanout($clock),\
        unbuffered before placement"
    }
  }
}
close $summary
puts "sta: done"
