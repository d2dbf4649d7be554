// Collar and spine checkers

module wm_collar_single_sva #(
    parameter int AW  = 11,
    parameter int DW  = 72,
    parameter int FDW = 64
) (
    input logic           clk,
    input logic           rst_n,
    input logic           test_active,
    input logic           col_en,
    input logic           col_rd,
    input logic           col_wr,
    input logic           rd_op,
    input logic           wr_op,
    input logic           hold_safe,
    input logic           hold_clamp,
    input logic           hold_intest,
    input logic           seg_iso,
    input logic           keep_iso,
    input logic           intest_active,
    input logic           clamp_en,
    input logic           col_fail,
    input logic [ AW-1:0] test_addr,
    input logic [ DW-1:0] test_data,
    input logic           f_me,
    input logic           f_we,
    input logic [ AW-1:0] f_addr,
    input logic [FDW-1:0] f_wdata,
    input logic [FDW-1:0] f_rdata,
    input logic [    1:0] f_flags,
    input logic [FDW-1:0] open_rdata,
    input logic [    1:0] open_flags,
    input logic           m_me,
    input logic           m_cken,
    input logic           m_we,
    input logic [ AW-1:0] m_addr,
    input logic [ DW-1:0] m_din
);

  logic held;
  logic clamp_only;
  logic active_before_q;
  logic out_hold;

  assign held       = hold_safe || hold_clamp || hold_intest;
  assign clamp_only = hold_clamp && !hold_safe && !hold_intest;

  // Expect the output hold from the second isolated cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_before_q <= 1'b0;
    else active_before_q <= test_active;
  end

  assign out_hold = test_active && active_before_q;

  // Isolation
  a_isolated_when_held_or_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_active == (col_en || held || seg_iso || keep_iso || intest_active))
  else $error("test_active does not follow the batch enable, the holds, the fuse access and the keep");

  a_no_test_op_in_segment_access :
  assert property (@(posedge clk) disable iff (!rst_n) seg_iso |-> !(col_rd || col_wr))
  else $error("test op reaches the macro during a segment access of the repair chain");

  a_safe_functional_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) out_hold |-> f_rdata == '0 && f_flags == '0)
  else $error("functional outputs not at the safe value under the output hold");

  a_open_functional_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_hold |-> f_rdata == open_rdata && f_flags == open_flags)
  else $error("functional outputs do not follow the read data outside the output hold");

  // Test side of the macro port in the cycles of test_active
  a_test_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_active |-> m_me == ((!held && (col_rd || col_wr)) || (clamp_only && clamp_en)))
  else $error("macro enable is not the test op or the clamp while isolated");

  a_test_write :
  assert property (@(posedge clk) disable iff (!rst_n) test_active |-> m_we == (!held && col_wr))
  else $error("macro write enable is not the test write while isolated");

  a_test_address_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_active |-> m_addr == test_addr && m_din == test_data)
  else $error("macro address or data not from the test side while isolated");

  // Wrapper holds
  a_safe_enables_low :
  assert property (@(posedge clk) disable iff (!rst_n) hold_safe || hold_intest |-> !m_me && !m_we)
  else $error("macro enabled under SAFE or INTEST");

  a_clamp_enables :
  assert property (@(posedge clk) disable iff (!rst_n) clamp_only |-> m_me == clamp_en && !m_we)
  else $error("clamped enable does not follow the update bit");

  a_clock_gate_enable :
  assert property (@(posedge clk) disable iff (!rst_n) m_cken == m_me)
  else $error("clock-gate enable differs from the macro enable");

  // Functional pass-through
  a_functional_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      !test_active |-> m_me == f_me && m_we == f_we && m_addr == f_addr &&
      m_din[FDW-1:0] == f_wdata)
  else $error("functional request not passed to the macro outside test");

  // Raise the test flags only after a read or write of this batch
  a_read_flag_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) col_rd == $past(rd_op))
  else $error("test read flag without a read op at an enabled collar");

  a_write_flag_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) col_wr == $past(wr_op))
  else $error("test write flag without a write op at an enabled collar");

  // Fail only from a batch collar
  a_fail_in_batch :
  assert property (@(posedge clk) disable iff (!rst_n) col_fail |-> $past(col_en, 2))
  else $error("fail bit raised by a collar outside the batch");

endmodule

module wm_collar_t128_sva #(
    parameter int AW = 9,
    parameter int DW = 128
) (
    input logic          clk,
    input logic          rst_n,
    input logic          test_active,
    input logic          col_en,
    input logic          col_rd,
    input logic          col_wr,
    input logic          rd_op,
    input logic          wr_op,
    input logic          hold_safe,
    input logic          hold_clamp,
    input logic          hold_intest,
    input logic          seg_iso,
    input logic          keep_iso,
    input logic [   1:0] clamp_en,
    input logic          col_fail,
    input logic [AW-1:0] test_addr,
    input logic [DW-1:0] test_data,
    input logic          f_re,
    input logic [AW-1:0] f_raddr,
    input logic [DW-1:0] f_rdata,
    input logic          f_we,
    input logic [AW-1:0] f_waddr,
    input logic [DW-1:0] f_wdata,
    input logic          m_re,
    input logic          m_rcken,
    input logic [AW-1:0] m_raddr,
    input logic [DW-1:0] m_dout,
    input logic          m_we,
    input logic          m_wcken,
    input logic [AW-1:0] m_waddr,
    input logic [DW-1:0] m_din
);

  logic held;
  logic clamp_only;
  logic active_before_q;
  logic out_hold;

  assign held       = hold_safe || hold_clamp || hold_intest;
  assign clamp_only = hold_clamp && !hold_safe && !hold_intest;

  // Expect the output hold from the second isolated cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_before_q <= 1'b0;
    else active_before_q <= test_active;
  end

  assign out_hold = test_active && active_before_q;

  // Isolation
  a_isolated_when_held_or_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_active == (col_en || held || seg_iso || keep_iso))
  else $error("test_active does not follow the batch enable, the holds, the fuse access and the keep");

  a_no_test_op_in_segment_access :
  assert property (@(posedge clk) disable iff (!rst_n) seg_iso |-> !(col_rd || col_wr))
  else $error("test op reaches the macro during a segment access of the repair chain");

  a_safe_functional_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) out_hold |-> f_rdata == '0)
  else $error("functional read data not at the safe value under the output hold");

  a_open_functional_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !out_hold |-> f_rdata == m_dout)
  else $error("functional read data does not follow the macro outside the output hold");

  // Test side of both macro ports in the cycles of test_active
  a_test_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_active |-> m_re == ((!held && col_rd) || (clamp_only && clamp_en[0])))
  else $error("read port enable is not the test read or the clamp while isolated");

  a_test_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_active |-> m_we == ((!held && col_wr) || (clamp_only && clamp_en[1])))
  else $error("write port enable is not the test write or the clamp while isolated");

  a_test_address_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_active |-> m_raddr == test_addr && m_waddr == test_addr && m_din == test_data)
  else $error("macro addresses or data not from the test side while isolated");

  // One test op per cycle
  a_one_port_in_test :
  assert property (@(posedge clk) disable iff (!rst_n) test_active && !held |-> !(m_re && m_we))
  else $error("read and write port enabled together by test ops");

  // Wrapper holds
  a_safe_enables_low :
  assert property (@(posedge clk) disable iff (!rst_n) hold_safe || hold_intest |-> !m_re && !m_we)
  else $error("macro enabled under SAFE or INTEST");

  a_clamp_enables :
  assert property (@(posedge clk) disable iff (!rst_n)
      clamp_only |-> m_re == clamp_en[0] && m_we == clamp_en[1])
  else $error("clamped enables do not follow the update bits");

  a_clock_gate_enables :
  assert property (@(posedge clk) disable iff (!rst_n) m_rcken == m_re && m_wcken == m_we)
  else $error("clock-gate enable differs from the port enable");

  // Functional pass-through
  a_functional_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      !test_active |-> m_re == f_re && m_raddr == f_raddr && m_we == f_we && m_waddr == f_waddr &&
      m_din == f_wdata)
  else $error("functional request not passed to the macro outside test");

  // Fail only from a batch collar
  a_fail_in_batch :
  assert property (@(posedge clk) disable iff (!rst_n) col_fail |-> $past(col_en, 2))
  else $error("fail bit raised by a collar outside the batch");

  // Raise the test flags only after a read or write of this batch
  a_read_flag_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) col_rd == $past(rd_op))
  else $error("test read flag without a read op at an enabled collar");

  a_write_flag_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) col_wr == $past(wr_op))
  else $error("test write flag without a write op at an enabled collar");

endmodule

module wm_collar_intest_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        test_active,
    input logic        hold_intest,
    input logic        intest_pick,
    input logic        intest_en,
    input logic [71:0] intest_data,
    input logic        intest_sel,
    input logic [71:0] intest_resp,
    input logic [63:0] f_wdata,
    input logic [71:0] m_dout,
    input logic [63:0] enc_data,
    input logic [71:0] dec_code
);

  logic active_before_q;
  logic out_hold;
  logic enable_cause;

  // Expect the output hold from the second isolated cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_before_q <= 1'b0;
    else active_before_q <= test_active;
  end

  assign out_hold     = test_active && active_before_q;
  assign enable_cause = hold_intest && intest_pick && out_hold;

  // Enable only inside the output hold, and never in its last cycle
  a_enable_under_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n) intest_en |-> out_hold ##1 out_hold)
  else $error("INTEST enable set outside the output hold or in its last cycle");

  a_enable_set :
  assert property (@(posedge clk) disable iff (!rst_n) enable_cause |=> intest_en)
  else $error("INTEST enable not set after the hold, the COLLAR pick and the output hold");

  a_enable_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_cause |=> !intest_en)
  else $error("INTEST enable not cleared after its hold, pick or output hold ended");

  // Stimulus at the ECC logic only under the enable
  a_stimulus_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_data == (intest_en ? intest_data[63:0] : f_wdata) &&
      dec_code == (intest_en ? intest_data : m_dout))
  else $error("encoder or decoder input does not follow the INTEST enable");

  // Response only from the chosen collar
  a_response_gated :
  assert property (@(posedge clk) disable iff (!rst_n) !intest_sel |-> intest_resp == '0)
  else $error("INTEST response driven by a collar that is not chosen");

  c_enable_set :
  cover property (@(posedge clk) disable iff (!rst_n) !intest_en ##1 intest_en);

  c_enable_clear_in_hold :
  cover property (@(posedge clk) disable iff (!rst_n) intest_en ##1 !intest_en && hold_intest);

endmodule

module wm_collar_r32_sva #(
    parameter int AW = 11,
    parameter int DW = 32
) (
    input logic          clk,
    input logic          rst_n,
    input logic          test_active,
    input logic          col_en,
    input logic          col_rd,
    input logic          col_data,
    input logic          col_check,
    input logic          enable_cmd,
    input logic          hold_safe,
    input logic          hold_clamp,
    input logic          hold_intest,
    input logic          clamp_en,
    input logic [AW-1:0] test_addr,
    input logic [DW-1:0] misr,
    input logic          f_me,
    input logic [AW-1:0] f_addr,
    input logic [DW-1:0] f_rdata,
    input logic          m_me,
    input logic          m_cken,
    input logic [AW-1:0] m_addr,
    input logic [DW-1:0] m_dout
);

  logic held;
  logic clamp_only;
  logic active_before_q;
  logic out_hold;

  assign held       = hold_safe || hold_clamp || hold_intest;
  assign clamp_only = hold_clamp && !hold_safe && !hold_intest;

  // Expect the output hold from the second isolated cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_before_q <= 1'b0;
    else active_before_q <= test_active;
  end

  assign out_hold = test_active && active_before_q;

  // Isolation
  a_isolated_when_held_or_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) test_active == (col_en || held))
  else $error("test_active does not follow the batch enable and the wrapper holds");

  a_safe_functional_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) out_hold |-> f_rdata == '0)
  else $error("functional read data not at the safe value under the output hold");

  a_open_functional_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !out_hold |-> f_rdata == m_dout)
  else $error("functional read data does not follow the macro outside the output hold");

  // Macro port
  a_test_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_active |-> m_me == ((!held && col_rd) || (clamp_only && clamp_en)) &&
      m_addr == test_addr)
  else $error("macro enable or address not from the test side while isolated");

  a_functional_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      !test_active |-> m_me == f_me && m_addr == f_addr)
  else $error("functional request not passed to the macro outside test");

  a_clock_gate_enable :
  assert property (@(posedge clk) disable iff (!rst_n) m_cken == m_me)
  else $error("clock-gate enable differs from the macro enable");

  // MISR
  a_misr_changes_on_read_or_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !(col_data || enable_cmd) |=> $stable(misr))
  else $error("MISR changed outside a read data cycle and an ENABLE");

  a_misr_cleared_by_enable :
  assert property (@(posedge clk) disable iff (!rst_n) enable_cmd |=> misr == '0)
  else $error("MISR not cleared by the ENABLE that names the collar");

  a_read_data_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) col_rd && !held |=> col_data)
  else $error("read data cycle not flagged after a test read");

  a_check_and_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(col_data && col_check))
  else $error("signature check in the data slot of a read");

endmodule

module wm_collar_transparent_sva #(
    parameter int DW      = 72,
    parameter int INFIELD = 0
) (
    input logic          clk,
    input logic          rst_n,
    input logic [   1:0] sp_op,
    input logic [   6:0] sp_field,
    input logic [   3:0] col_index,
    input logic          col_en,
    input logic          col_rdflag,
    input logic [DW-1:0] test_data,
    input logic [DW-1:0] m_dout,
    input logic          dout_parity,
    input logic          col_fail,
    input logic          col_bit0
);

  logic named_transparent;
  logic release_all;
  logic transparent_q;

  assign named_transparent = sp_op == 2'd3 && sp_field[6:4] == 3'd4 && sp_field[3:0] == col_index;
  assign release_all = sp_op == 2'd3 && sp_field[6:4] == 3'd2;

  if (INFIELD != 0) begin : g_transparent
    // Follow the mode from the commands
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) transparent_q <= 1'b0;
      else transparent_q <= named_transparent || (transparent_q && !release_all);
    end

    a_transparent_in_batch :
    assert property (@(posedge clk) disable iff (!rst_n) transparent_q |-> col_en)
    else $error("collar in transparent mode outside the batch");

    a_transparent_write_data :
    assert property (@(posedge clk) disable iff (!rst_n) transparent_q |-> test_data == ~m_dout)
    else $error("transparent write data is not the complement of the macro's read data");

    a_transparent_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        transparent_q && col_rdflag |=> col_fail == $past(dout_parity))
    else $error("transparent read does not return the word's parity on the fail line");

    a_transparent_bit0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        transparent_q && col_rdflag |=> col_bit0 == $past(m_dout[0]))
    else $error("transparent read does not return bit 0 on the second line");

    a_bit0_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !(transparent_q && col_rdflag) |=> !col_bit0)
    else $error("second line set outside the data cycle of a transparent read");

    c_transparent_read :
    cover property (@(posedge clk) disable iff (!rst_n) transparent_q && col_rdflag);
  end else begin : g_no_transparent
    assign transparent_q = 1'b0;

    a_command_ignored :
    assert property (@(posedge clk) disable iff (!rst_n) named_transparent |=> col_en == $past(col_en))
    else $error("transparent command acted in a build without the in-field test");

    a_no_bit0 :
    assert property (@(posedge clk) disable iff (!rst_n) !col_bit0)
    else $error("second line set in a build without the in-field test");
  end

endmodule

module wm_collar_parity_sva #(
    parameter int DW      = 72,
    parameter int INFIELD = 0
) (
    input logic          clk,
    input logic          rst_n,
    input logic [DW-1:0] code,
    input logic          dout_parity
);

  // On S72 the parity comes from the decoder's syndrome
  a_word_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      dout_parity == (INFIELD != 0 ? ^code : 1'b0))
  else $error("transparent parity is not the XOR of the whole raw word");

endmodule

module wm_spine_sva #(
    parameter int          NMEM    = 1,
    parameter int          AW      = 11,
    parameter logic [31:0] STAGES  = 32'h0,
    parameter int          INFIELD = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            1:0] sp_op,
    input logic [NMEM*(4+AW)-1:0] tap_word,
    input logic [       NMEM-1:0] col_fail,
    input logic [       NMEM-1:0] ret_fail,
    input logic [       NMEM-1:0] col_bit0,
    input logic [       NMEM-1:0] ret_bit0
);

  localparam int WORD_W = 4 + AW;

  function automatic int stage_count(int index);
    return int'((STAGES >> (2 * index)) & 3) + 1;
  endfunction

  function automatic int max_stage_count();
    int result = 1;
    for (int index = 0; index < NMEM; index++) begin
      if (stage_count(index) > result) result = stage_count(index);
    end
    return result;
  endfunction

  localparam int LAST_STAGE = max_stage_count();

  // Count cycles since reset so that $past never reaches into reset
  int unsigned cycles_out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_out_of_reset <= 0;
    else if (cycles_out_of_reset < 16) cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  for (genvar m = 0; m < NMEM; m++) begin : g_collar
    localparam int S = stage_count(m);
    localparam int RETURN_DEPTH = LAST_STAGE - S + 1;

    // Forward latency to the tap: S - 1 stages
    if (S == 1) begin : g_issue_tap
      a_tap_op :
      assert property (@(posedge clk) disable iff (!rst_n) tap_word[m*WORD_W+AW+2+:2] == sp_op)
      else $error("collar %0d tap does not show the issue register", m);
    end else begin : g_stage_tap
      a_tap_op :
      assert property (@(posedge clk) disable iff (!rst_n)
          cycles_out_of_reset >= S - 1 |-> tap_word[m*WORD_W+AW+2+:2] == $past(
          sp_op, S - 1
      ))
      else $error("collar %0d tap op is not the op issued %0d cycles before", m, S - 1);
    end

    // Return latency: L - S delay flops plus the return register
    a_return_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        cycles_out_of_reset >= RETURN_DEPTH |-> ret_fail[m] == $past(
        col_fail[m], RETURN_DEPTH
    ))
    else $error("collar %0d fail does not return after %0d cycles", m, RETURN_DEPTH);

    // Second line with the same delay, or held at 0 without the in-field test
    if (INFIELD != 0) begin : g_bit0
      a_bit0_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          cycles_out_of_reset >= RETURN_DEPTH |-> ret_bit0[m] == $past(
          col_bit0[m], RETURN_DEPTH
      ))
      else $error("collar %0d second line does not return after %0d cycles", m, RETURN_DEPTH);
    end else begin : g_no_bit0
      a_bit0_absent :
      assert property (@(posedge clk) disable iff (!rst_n) !ret_bit0[m])
      else $error("collar %0d second line set in a build without the in-field test", m);
    end
  end

endmodule

bind wm_collar_s72 wm_collar_single_sva #(
    .AW (11),
    .DW (72),
    .FDW(64)
) u_collar_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .test_active  (test_active),
    .col_en       (u_test.col_en_q),
    .col_rd       (u_test.col_rd_q),
    .col_wr       (u_test.col_wr_q),
    .rd_op        (u_test.col_en_q && u_test.sp_op == 2'd1),
    .wr_op        (u_test.col_en_q && u_test.sp_op == 2'd2),
    .hold_safe    (hold_safe),
    .hold_clamp   (hold_clamp),
    .hold_intest  (hold_intest),
    .seg_iso      (seg_iso),
    .keep_iso     (col_keep),
    .intest_active(intest_en_q || intest_tail_q),
    .clamp_en     (clamp_en[0]),
    .col_fail     (col_fail),
    .test_addr    (u_test.test_addr),
    .test_data    (u_test.test_data),
    .f_me         (f_me),
    .f_we         (f_we),
    .f_addr       (f_addr),
    .f_wdata      (f_wdata),
    .f_rdata      (f_rdata),
    .f_flags      (f_flags),
    .open_rdata   (u_dec.data),
    .open_flags   ({u_dec.ded, u_dec.sec}),
    .m_me         (m_ctrl[0]),
    .m_cken       (m_ctrl[1]),
    .m_we         (m_ctrl[2]),
    .m_addr       (m_addr),
    .m_din        (m_din)
);

bind wm_collar_s72 wm_collar_intest_sva u_intest_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_active(test_active),
    .hold_intest(hold_intest),
    .intest_pick(intest_pick),
    .intest_en  (intest_en_q),
    .intest_data(intest_data),
    .intest_sel (intest_sel),
    .intest_resp(intest_resp),
    .f_wdata    (f_wdata),
    .m_dout     (m_dout),
    .enc_data   (enc_data),
    .dec_code   (dec_code)
);

bind wm_collar_s32 wm_collar_single_sva #(
    .AW (8),
    .DW (32),
    .FDW(32)
) u_collar_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .test_active  (test_active),
    .col_en       (u_test.col_en_q),
    .col_rd       (u_test.col_rd_q),
    .col_wr       (u_test.col_wr_q),
    .rd_op        (u_test.col_en_q && u_test.sp_op == 2'd1),
    .wr_op        (u_test.col_en_q && u_test.sp_op == 2'd2),
    .hold_safe    (hold_safe),
    .hold_clamp   (hold_clamp),
    .hold_intest  (hold_intest),
    .seg_iso      (1'b0),
    .keep_iso     (col_keep),
    .intest_active(1'b0),
    .clamp_en     (clamp_en[0]),
    .col_fail     (col_fail),
    .test_addr    (u_test.test_addr),
    .test_data    (u_test.test_data),
    .f_me         (f_me),
    .f_we         (f_we),
    .f_addr       (f_addr),
    .f_wdata      (f_wdata),
    .f_rdata      (f_rdata),
    .f_flags      (2'b00),
    .open_rdata   (m_dout),
    .open_flags   (2'b00),
    .m_me         (m_ctrl[0]),
    .m_cken       (m_ctrl[1]),
    .m_we         (m_ctrl[2]),
    .m_addr       (m_addr),
    .m_din        (m_din)
);

bind wm_collar_t128 wm_collar_t128_sva #(
    .AW(9),
    .DW(128)
) u_collar_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_active(test_active),
    .col_en     (u_test.col_en_q),
    .col_rd     (u_test.col_rd_q),
    .col_wr     (u_test.col_wr_q),
    .rd_op      (u_test.col_en_q && u_test.sp_op == 2'd1),
    .wr_op      (u_test.col_en_q && u_test.sp_op == 2'd2),
    .hold_safe  (hold_safe),
    .hold_clamp (hold_clamp),
    .hold_intest(hold_intest),
    .seg_iso    (seg_iso),
    .keep_iso   (col_keep),
    .clamp_en   (clamp_en),
    .col_fail   (col_fail),
    .test_addr  (u_test.test_addr),
    .test_data  (u_test.test_data),
    .f_re       (f_re),
    .f_raddr    (f_raddr),
    .f_rdata    (f_rdata),
    .f_we       (f_we),
    .f_waddr    (f_waddr),
    .f_wdata    (f_wdata),
    .m_re       (m_ren[0]),
    .m_rcken    (m_ren[1]),
    .m_raddr    (m_raddr),
    .m_dout     (m_dout),
    .m_we       (m_wen[0]),
    .m_wcken    (m_wen[1]),
    .m_waddr    (m_waddr),
    .m_din      (m_din)
);

bind wm_collar_r32 wm_collar_r32_sva #(
    .AW(11),
    .DW(32)
) u_collar_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_active(test_active),
    .col_en     (col_en_q),
    .col_rd     (col_rd_q),
    .col_data   (col_data_q),
    .col_check  (col_check_q),
    .enable_cmd (sp_cmd_enable),
    .hold_safe  (hold_safe),
    .hold_clamp (hold_clamp),
    .hold_intest(hold_intest),
    .clamp_en   (clamp_en[0]),
    .test_addr  (sp_held[12:2]),
    .misr       (misr_q),
    .f_me       (f_me),
    .f_addr     (f_addr),
    .f_rdata    (f_rdata),
    .m_me       (m_ctrl[0]),
    .m_cken     (m_ctrl[1]),
    .m_addr     (m_addr),
    .m_dout     (m_dout)
);

bind wm_spine wm_spine_sva #(
    .NMEM   (NMEM),
    .AW     (AW),
    .STAGES (STAGES),
    .INFIELD(INFIELD)
) u_spine_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .sp_op   (sp_op),
    .tap_word(tap_word),
    .col_fail(col_fail),
    .ret_fail(ret_fail),
    .col_bit0(col_bit0),
    .ret_bit0(ret_bit0)
);

bind wm_collar_test wm_collar_transparent_sva #(
    .DW     (DW),
    .INFIELD(INFIELD)
) u_transparent_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .sp_op      (sp_op),
    .sp_field   (sp_field),
    .col_index  (col_index),
    .col_en     (col_en_q),
    .col_rdflag (col_rdflag_q),
    .test_data  (test_data),
    .m_dout     (m_dout),
    .dout_parity(dout_parity),
    .col_fail   (col_fail),
    .col_bit0   (col_bit0)
);

bind wm_collar_s72 wm_collar_parity_sva #(
    .DW     (72),
    .INFIELD(INFIELD)
) u_parity_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .code       (dec_code),
    .dout_parity(dout_parity)
);

bind wm_collar_t128 wm_collar_parity_sva #(
    .DW     (128),
    .INFIELD(INFIELD)
) u_parity_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .code       (m_dout),
    .dout_parity(dout_parity)
);

bind wm_collar_s32 wm_collar_parity_sva #(
    .DW     (32),
    .INFIELD(INFIELD)
) u_parity_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .code       (m_dout),
    .dout_parity(dout_parity)
);
