// S32 collar

module wm_collar_s32 #(
    parameter integer INFIELD = 0
) (
    input         clk,
    input         rst_n,
    input  [11:0] sp_word,
    input  [ 9:0] sp_held,
    input  [ 3:0] col_index,
    input  [31:0] iosel,
    input  [31:0] iosel_n,
    input         hold_safe,
    input         hold_clamp,
    input         hold_intest,
    input  [ 0:0] clamp_en,
    input         keep_iso,
    output        col_fail,
    output        col_bit0,
    output        test_active,

    // Functional port
    input         f_me,
    input         f_we,
    input  [ 7:0] f_addr,
    input  [31:0] f_wdata,
    output [31:0] f_rdata,

    // Macro port
    output [ 2:0] m_ctrl,
    output [ 7:0] m_addr,
    output [31:0] m_din,
    input  [31:0] m_dout
);

  `include "wm_shapes.vh"

  // Bits of the macro control vector. A one-bit port here would name the net that drives
  // the block's output port, and synthesis then adds a buffer to that port.
  localparam integer CTRL_ME = 0;
  localparam integer CTRL_CKEN = 1;
  localparam integer CTRL_WE = 2;

  wire              col_held;
  wire              col_keep;
  wire              dout_parity;
  wire              col_en;
  wire              col_clamp_me;
  wire              test_rd;
  wire              test_wr;
  wire [S32_AW-1:0] test_addr;
  wire [S32_DW-1:0] test_data;
  reg               out_hold_q;
  wire              out_hold;

  // Keep the memory isolated for the in-field sequencer
  generate
    if (INFIELD != 0) begin : g_keep
      assign col_keep = keep_iso;
    end else begin : g_no_keep
      wire keep_unused = keep_iso;

      assign col_keep = 1'b0;
    end
  endgenerate

  // Take the raw word's parity for transparent reads
  generate
    if (INFIELD != 0) begin : g_parity
      assign dout_parity = ^m_dout;
    end else begin : g_no_parity
      assign dout_parity = 1'b0;
    end
  endgenerate

  // Combine wrapper holds
  assign col_held     = hold_safe || hold_clamp || hold_intest;
  assign col_clamp_me = hold_clamp && !hold_safe && !hold_intest && clamp_en[0];
  assign test_active  = col_en || col_held || col_keep;

  // Test path
  wm_collar_test #(
      .AW        (S32_AW),
      .DW        (S32_DW),
      .CLASS_MASK(S32_CLASS_MASK),
      .INFIELD   (INFIELD)
  ) u_test (
      .clk            (clk),
      .rst_n          (rst_n),
      .sp_word        (sp_word),
      .sp_held        (sp_held),
      .col_index      (col_index),
      .iosel          (iosel),
      .iosel_n        (iosel_n),
      .held           (col_held),
      .read_port_other(test_wr || col_clamp_me),
      .m_dout         (m_dout),
      .dout_parity    (dout_parity),
      .col_en         (col_en),
      .test_rd        (test_rd),
      .test_wr        (test_wr),
      .test_addr      (test_addr),
      .test_data      (test_data),
      .col_fail       (col_fail),
      .col_bit0       (col_bit0)
  );

  // Drive the macro port
  assign m_ctrl[CTRL_ME]   = test_active ? (test_rd || test_wr || col_clamp_me) : f_me;
  assign m_ctrl[CTRL_CKEN] = m_ctrl[CTRL_ME];
  assign m_ctrl[CTRL_WE]   = test_active ? test_wr : f_we;
  assign m_addr            = test_active ? test_addr : f_addr;
  assign m_din             = test_active ? test_data : f_wdata;

  // Hold functional read data from the second isolated cycle
  // A functional read accepted at the edge that isolates the memory still returns its data.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_hold_q <= 1'b0;
    end else begin
      out_hold_q <= test_active;
    end
  end

  assign out_hold = test_active && out_hold_q;
  assign f_rdata  = out_hold ? {S32_DW{1'b0}} : m_dout;

endmodule
