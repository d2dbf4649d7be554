# wisent-mbist timing constraints

# Clocks, in picoseconds like the ASAP7 libraries
create_clock -name clk -period 2222 [get_ports clk]
create_clock -name tck -period 20000 [get_ports tck]

# Crossings between clk and tck
# Each crossing is bounded by one clk period on its data path alone, and has no
# hold check because the clocks have no phase relation. -ignore_clock_latency
# gives the data-path-only bound, so clock tree delays after CTS do not count.
# A crossing that none of these cover is timed as a same-edge path and fails.
set xing_max_delay 2222

# Find flops by path in the hierarchical netlist or by the flattened name
proc wm_xing_cells {paths} {
  set cells {}
  foreach path $paths {
    set cells [concat $cells [get_cells -quiet $path] \
      [get_cells -quiet [string map {/ .} $path]]]
  }
  if {[llength $cells] == 0} {
    error "wm_mbist.sdc: no cells match $paths"
  }
  return $cells
}

# Synchronizer inputs, so the value settles well within the first flop's cycle
set xing_sync_first [get_cells -hierarchical *sync_meta_q*]
if {[llength $xing_sync_first] == 0} {
  error "wm_mbist.sdc: no synchronizer flops found"
}
set_max_delay -ignore_clock_latency $xing_max_delay \
  -from [get_clocks tck] -to $xing_sync_first
set_max_delay -ignore_clock_latency $xing_max_delay \
  -from [get_clocks clk] -to $xing_sync_first

# Register-access request fields. They stop shifting a tck cycle before the
# request flop rises and hold until the acknowledge, and the request reaches the
# decode two clk edges after it rises at the earliest, so they get two periods.
set xing_wdr u_core/g_cl*.u_cluster/u_wrapper/u_wdr
set xing_request [wm_xing_cells [list $xing_wdr/wdr_shift_q* $xing_wdr/wr_addr* \
  $xing_wdr/wr_wdata* $xing_wdr/wr_write*]]
set_max_delay -ignore_clock_latency [expr {2 * $xing_max_delay}] \
  -from $xing_request -to [get_clocks clk]

# Register-access response, loaded at the grant and held until the next
# request, which cannot start before the acknowledge is seen in tck
set xing_response [wm_xing_cells {u_core/g_cl*.u_cluster/u_reg_xing/rdata*
  u_core/g_cl*.u_cluster/u_reg_xing/err*}]
set_max_delay -ignore_clock_latency $xing_max_delay \
  -from $xing_response -to [get_clocks tck]

# INTEST stimulus and response. The stimulus is applied only after the
# synchronized hold reaches the collar, and both are static while the WBR
# captures the response, many tck cycles later.
set xing_wbr u_core/g_cl*.u_cluster/u_wrapper/u_wbr
set xing_intest_capture [wm_xing_cells [list $xing_wbr/intest_data* $xing_wbr/wbr_top*]]
set xing_intest_stimulus [concat $xing_intest_capture [wm_xing_cells [list \
  $xing_wbr/intest_collar* $xing_wbr/intest_select* $xing_wbr/g_intest.wbr_control_q* \
  u_core/g_cl*.u_cluster/u_wrapper/wr_intest*]]]
set_max_delay -ignore_clock_latency $xing_max_delay \
  -from $xing_intest_stimulus -to [get_clocks clk]
set_max_delay -ignore_clock_latency $xing_max_delay \
  -from [get_clocks clk] -to $xing_intest_capture

set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]

# Port groups
set clk_functional_inputs [get_ports {
  f72_me* f72_we* f72_addr* f72_wdata*
  f128_re* f128_raddr* f128_we* f128_waddr* f128_wdata*
  f32_me* f32_we* f32_addr* f32_wdata*
  fr32_me* fr32_addr*
}]
set clk_functional_outputs [get_ports {
  f72_rdata* f72_sec* f72_ded* f128_rdata* f32_rdata* fr32_rdata*
}]
set macro_read_data [get_ports {m72_dout* m128_dout* m32_dout* mr32_dout*}]
set macro_controls [get_ports {
  m72_me* m72_cken* m72_we* m72_addr* m72_din*
  m128_re* m128_rcken* m128_raddr* m128_we* m128_wcken* m128_waddr* m128_din*
  m32_me* m32_cken* m32_we* m32_addr* m32_din*
  mr32_me* mr32_cken* mr32_addr*
}]
set clk_soc_outputs [get_ports {irq test_active* func_rst_n}]

# APB, eFuse and repair ports exist in the Full top only. Lean leaves these
# groups empty, and a Full port that no group reaches is still caught by the
# unconstrained endpoint check.
set repair_ports [get_ports -quiet {
  m72_rr_valid* m72_rr_addr* m72_cr_valid* m72_cr_io*
  m128_rr_valid* m128_rr_addr* m128_cr_valid* m128_cr_io*
}]
set full_soc_inputs [get_ports -quiet {
  paddr* psel penable pwrite pwdata* pstrb* pprot*
  efuse_rdata* efuse_ready efuse_busy
}]
set full_soc_outputs [get_ports -quiet {
  prdata* pready pslverr efuse_rd efuse_addr* efuse_pgm efuse_bit*
}]

# In-field handshake, Full only. A build without in-field test keeps one bit of
# each, so the groups are constrained alike in every Full build.
set infield_inputs [get_ports -quiet {ift_gnt*}]
set infield_outputs [get_ports -quiet {ift_req*}]
set tck_inputs [get_ports {
  tms tdi wsp_selectwir* wsp_shiftwr* wsp_capturewr* wsp_updatewr*
  wsp_transferdr* wsp_wsi*
}]
set tck_outputs [get_ports {tdo tdo_en wsp_wso*}]
set reset_inputs [get_ports {rst_n trst_n wsp_wrstn*}]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.9 [all_outputs]

# SoC logic in the clk domain
# Logic outside the block gets about 40 percent of the cycle on either side.
set_input_delay -clock clk -max 900 $clk_functional_inputs
set_input_delay -clock clk -min 100 $clk_functional_inputs
set_output_delay -clock clk -max 900 $clk_functional_outputs
set_output_delay -clock clk -min 0 $clk_functional_outputs
set_output_delay -clock clk -max 900 $clk_soc_outputs
set_output_delay -clock clk -min 0 $clk_soc_outputs
if {[llength $full_soc_inputs] > 0} {
  set_input_delay -clock clk -max 900 $full_soc_inputs
  set_input_delay -clock clk -min 100 $full_soc_inputs
}
if {[llength $full_soc_outputs] > 0} {
  set_output_delay -clock clk -max 900 $full_soc_outputs
  set_output_delay -clock clk -min 0 $full_soc_outputs
}
if {[llength $infield_inputs] > 0} {
  set_input_delay -clock clk -max 900 $infield_inputs
  set_input_delay -clock clk -min 100 $infield_inputs
}
if {[llength $infield_outputs] > 0} {
  set_output_delay -clock clk -max 900 $infield_outputs
  set_output_delay -clock clk -min 0 $infield_outputs
}

# INTEST enable of each S72 collar to that collar's own functional outputs. The
# enable rises only under the collar's output hold and falls a cycle before the
# hold ends, so every value it launches reaches f72_rdata, f72_sec and f72_ded
# only while they are forced to 0. The decode path from m72_dout to those ports
# stays timed. The collars are numbered by cluster and then by collar, as the top
# level numbers the S72 memories.
set s72_memories [llength [get_ports -quiet f72_sec*]]
if {$s72_memories > 0} {
  set s72_data_bits [expr {[llength [get_ports f72_rdata*]] / $s72_memories}]
  set s72_enables {}
  foreach path {
    u_core/g_cl*.u_cluster/g_s72.g_mem*.u_collar/intest_en_q*
    u_core.g_cl*.u_cluster.g_s72.g_mem*.u_collar.intest_en_q*
  } {
    foreach cell [get_cells -quiet $path] {
      set name [get_full_name $cell]
      if {![regexp {g_cl\[([0-9]+)\]\.g_built\.u_cluster[./]g_s72\.g_mem\[([0-9]+)\]} $name \
        -> cluster collar]} {
        error "wm_mbist.sdc: cannot place the INTEST enable $name"
      }
      lappend s72_enables [list $cluster $collar $cell]
    }
  }
  if {[llength $s72_enables] != $s72_memories} {
    error "wm_mbist.sdc: [llength $s72_enables] S72 INTEST enable flops for $s72_memories S72 memories"
  }
  set s72_index 0
  foreach enable [lsort -integer -index 0 [lsort -integer -index 1 $s72_enables]] {
    # A build with one S72 memory has one-bit flag ports, which carry no index
    if {$s72_memories == 1} {
      set outputs [list f72_sec f72_ded]
    } else {
      set outputs [list "f72_sec\[$s72_index\]" "f72_ded\[$s72_index\]"]
    }
    for {set bit 0} {$bit < $s72_data_bits} {incr bit} {
      lappend outputs "f72_rdata\[[expr {$s72_index * $s72_data_bits + $bit}]\]"
    }
    set output_ports [get_ports -quiet $outputs]
    if {[llength $output_ports] != [llength $outputs]} {
      error "wm_mbist.sdc: functional outputs of S72 memory $s72_index not found"
    }
    set_false_path -from [lindex $enable 2] -to $output_ports
    incr s72_index
  }
}

# Macro ports, from the fakeram7 clock-to-output of 218 ps and its setup and
# hold of 50 ps, each widened by 100 ps for wiring and clock skew at the macro.
# The read data arrives at 218 + 100 ps at the latest and 218 - 100 ps at the
# earliest, and the macro inputs need 50 + 100 ps of setup and of hold.
set macro_skew 100
set macro_clk_to_q 218
set macro_setup_hold 50
set_input_delay -clock clk -max [expr {$macro_clk_to_q + $macro_skew}] $macro_read_data
set_input_delay -clock clk -min [expr {$macro_clk_to_q - $macro_skew}] $macro_read_data
set_output_delay -clock clk -max [expr {$macro_setup_hold + $macro_skew}] $macro_controls
set_output_delay -clock clk -min [expr {-($macro_setup_hold + $macro_skew)}] $macro_controls
if {[llength $repair_ports] > 0} {
  set_output_delay -clock clk -max [expr {$macro_setup_hold + $macro_skew}] $repair_ports
  set_output_delay -clock clk -min [expr {-($macro_setup_hold + $macro_skew)}] $repair_ports
}

# Test access in the tck domain
set_input_delay -clock tck -max 4000 $tck_inputs
set_input_delay -clock tck -min 500 $tck_inputs
set_output_delay -clock tck -max 4000 $tck_outputs
set_output_delay -clock tck -min 0 $tck_outputs

# Resets
set_input_delay -clock clk -max 900 [get_ports rst_n]
set_input_delay -clock clk -min 100 [get_ports rst_n]
set_input_delay -clock tck -max 4000 [get_ports {trst_n wsp_wrstn*}]
set_input_delay -clock tck -min 500 [get_ports {trst_n wsp_wrstn*}]

# The reset ports are asserted asynchronously and carry no timing of their own.
# rst_n is released through the reset synchronizer, whose output is timed
# normally. trst_n and WRSTN are released while TMS or the WSP holds the test
# logic idle, so their release has no timed relation to tck.
set_false_path -from $reset_inputs
