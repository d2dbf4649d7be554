# Slow-corner timing and area of the flow netlist

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] timing.tcl]

set out $::env(WM_SYNTH_DIR)

proc wm_read_file {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

proc wm_cell_area {} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set area 0.0
  set count 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    incr count
  }
  return [list $area $count]
}

proc wm_area_line {summary label} {
  lassign [wm_cell_area] area count
  puts $summary [format "area %s %.3f %d" $label $area $count]
  puts [format "sta: %s netlist, %d cells, %.2f um2" $label $count $area]
}

# Setup and hold at the slow corner, and hold at the fast corner too, because
# the hold repair works on both
proc wm_summary {summary failing label} {
  wm_area_line $summary $label
  foreach group [wm_path_groups] {
    foreach delay {max min} {
      wm_group_slack $summary $failing $label WC $group $delay
    }
    wm_group_slack $summary $failing $label BC $group min
  }
}

# Count the buffers that the hold repair inserted, by the name the resizer gives them
proc wm_hold_buffers {summary} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set count 0
  set area 0.0
  array set by_master {}
  foreach inst [$block getInsts] {
    if {[string match hold* [$inst getName]]} {
      set master [$inst getMaster]
      set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
      incr count
      incr by_master([$master getName])
    }
  }
  puts $summary [format "hold_buffers %d %.3f" $count $area]
  puts [format "sta: %d hold buffers, %.2f um2" $count $area]
  foreach name [lsort [array names by_master]] {
    puts "sta:   $name $by_master($name)"
  }
}

# Check that the flow kept the constraint file unchanged
if {[wm_read_file $::env(RESULTS_DIR)/1_2_yosys.sdc] ne [wm_read_file $::env(SDC_FILE)]} {
  error "sta: the flow's copy of the constraints differs from $::env(SDC_FILE)"
}

# Load the flattened netlist with the flow's libraries and layer RC
load_design 1_synth.odb 1_2_yosys.sdc
set_dont_use $::env(DONT_USE_CELLS)
set summary [open $out/sta_summary.txt w]
set failing [open $out/sta_failing.txt w]

# Check the constraints
puts "sta: checking constraints"
check_setup -verbose -no_input_delay -no_output_delay -multiple_clock \
  -no_clock -unconstrained_endpoints -loops > $out/sta_check.txt
set check_text [string trim [wm_read_file $out/sta_check.txt]]
set check_lines [expr {$check_text eq "" ? 0 : [llength [split $check_text "\n"]]}]
puts $summary "check $check_lines"
if {$check_lines > 0} {
  puts "sta: constraint check findings, see $out/sta_check.txt"
  puts [join [lrange [split $check_text "\n"] 0 19] "\n"]
}
puts "sta: checking the delays on every port"
wm_port_delays $summary $out/sta_written.sdc

# Time the netlist as synthesized
puts "sta: timing the synthesized netlist"
wm_summary $summary "" unbuffered

# Buffer for fanout, slew and capacitance without placement, so wires add no load.
# Plain repair_design leaves unplaced drivers alone, so the pre-placement round is
# the one that buffers here.
puts "sta: buffering with repair_design"
set start [clock seconds]
set repair_args {-pre_placement -verbose}
append_env_var repair_args CAP_MARGIN -cap_margin 1
append_env_var repair_args SLEW_MARGIN -slew_margin 1
log_cmd repair_design {*}$repair_args
puts "sta: repair_design took [expr {[clock seconds] - $start}] s"
wm_area_line $summary designed

# Repair hold with the layout flow's hold margin, so the judged netlist carries
# the delay cells that the macro port hold budget needs
puts "sta: buffering for hold with repair_timing"
set start [clock seconds]
set hold_args {-hold -verbose}
append_env_var hold_args HOLD_SLACK_MARGIN -hold_margin 1
log_cmd repair_timing {*}$hold_args
puts "sta: repair_timing took [expr {[clock seconds] - $start}] s"
wm_hold_buffers $summary

# Time the buffered netlist and write its worst paths
puts "sta: timing the buffered netlist"
wm_summary $summary $failing buffered
close $failing
close $summary
report_checks -path_delay max -group_path_count 5 -format full_clock \
  -fields {slew capacitance fanout} -corner WC > $out/sta_setup.txt
report_checks -path_delay min -group_path_count 5 -format full_clock \
  -corner WC > $out/sta_hold.txt
report_checks -path_delay min -group_path_count 5 -format full_clock \
  -corner BC > $out/sta_hold_bc.txt
puts "sta: done"
