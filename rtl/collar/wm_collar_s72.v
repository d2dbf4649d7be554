// S72 collar

module wm_collar_s72 #(
    parameter integer INFIELD = 0
) (
    input         clk,
    input         rst_n,
    input  [14:0] sp_word,
    input  [12:0] sp_held,
    input  [ 3:0] col_index,
    input  [71:0] iosel,
    input  [71:0] iosel_n,
    input         hold_safe,
    input         hold_clamp,
    input         hold_intest,
    input  [ 0:0] clamp_en,
    input         seg_iso,
    input         keep_iso,
    output        col_fail,
    output        col_bit0,
    output        test_active,

    // Functional port
    input         f_me,
    input         f_we,
    input  [10:0] f_addr,
    input  [63:0] f_wdata,
    output [63:0] f_rdata,
    output [ 1:0] f_flags,

    // Macro port
    output [ 2:0] m_ctrl,
    output [10:0] m_addr,
    output [71:0] m_din,
    input  [71:0] m_dout,

    // INTEST stimulus and response
    input         intest_pick,
    input  [71:0] intest_data,
    input         intest_sel,
    input         intest_select,
    output [71:0] intest_resp
);

  `include "wm_shapes.vh"

  localparam integer S72_CHECK_W = S72_DW - S72_FDW;
  localparam integer FLAG_PAD_W = S72_CHECK_W - 2;

  // Bits of the macro control and functional flag vectors. A one-bit port here would
  // name the net that drives the block's output port, and synthesis then adds a buffer
  // to that port.
  localparam integer CTRL_ME = 0;
  localparam integer CTRL_CKEN = 1;
  localparam integer CTRL_WE = 2;
  localparam integer FLAG_SEC = 0;
  localparam integer FLAG_DED = 1;

  wire                   col_held;
  wire                   col_en;
  wire                   col_clamp_me;
  wire                   test_rd;
  wire                   test_wr;
  wire [     S72_AW-1:0] test_addr;
  wire [     S72_DW-1:0] test_data;
  wire [    S72_FDW-1:0] enc_data;
  wire [S72_CHECK_W-1:0] enc_check;
  wire [     S72_DW-1:0] dec_code;
  wire [    S72_FDW-1:0] dec_data;
  wire                   dec_sec;
  wire                   dec_ded;
  wire [S72_CHECK_W-1:0] dec_syndrome;
  wire                   dout_parity;
  wire                   col_keep;
  reg                    out_hold_q;
  wire                   out_hold;
  reg                    intest_en_q;
  reg                    intest_tail_q;

  // Keep the memory isolated for the in-field sequencer
  generate
    if (INFIELD != 0) begin : g_keep
      assign col_keep = keep_iso;
    end else begin : g_no_keep
      wire keep_unused = keep_iso;

      assign col_keep = 1'b0;
    end
  endgenerate

  // Combine wrapper holds
  assign col_held     = hold_safe || hold_clamp || hold_intest;
  assign col_clamp_me = hold_clamp && !hold_safe && !hold_intest && clamp_en[0];
  assign test_active  = col_en || col_held || seg_iso || col_keep || intest_en_q || intest_tail_q;

  // Test path
  wm_collar_test #(
      .AW        (S72_AW),
      .DW        (S72_DW),
      .CLASS_MASK(S72_CLASS_MASK),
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

  // Enable INTEST once the outputs are held
  // The enable and its tail flop both keep test_active up, so the output hold covers the cycle
  // after every cycle of the enable, even when the wrapper hold ends at the edge that sets it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intest_en_q   <= 1'b0;
      intest_tail_q <= 1'b0;
    end else begin
      intest_en_q   <= hold_intest && intest_pick && out_hold;
      intest_tail_q <= intest_en_q;
    end
  end

  // Switch the encoder and decoder inputs to the stimulus
  assign enc_data = intest_en_q ? intest_data[S72_FDW-1:0] : f_wdata;
  assign dec_code = intest_en_q ? intest_data : m_dout;

  wm_secded_enc u_enc (
      .data      (enc_data),
      .check_bits(enc_check)
  );

  wm_secded_dec u_dec (
      .code    (dec_code),
      .data    (dec_data),
      .sec     (dec_sec),
      .ded     (dec_ded),
      .syndrome(dec_syndrome)
  );

  // Take the raw word's parity from the syndrome
  // Every column of the code has odd weight, so the syndrome bits XOR to the parity of all 72
  // codeword bits, and no XOR tree over the word is needed.
  generate
    if (INFIELD != 0) begin : g_parity
      assign dout_parity = ^dec_syndrome;
    end else begin : g_no_parity
      wire [S72_CHECK_W-1:0] syndrome_unused = dec_syndrome;

      assign dout_parity = 1'b0;
    end
  endgenerate

  // Drive the macro port
  assign m_ctrl[CTRL_ME]   = test_active ? (test_rd || test_wr || col_clamp_me) : f_me;
  assign m_ctrl[CTRL_CKEN] = m_ctrl[CTRL_ME];
  assign m_ctrl[CTRL_WE]   = test_active ? test_wr : f_we;
  assign m_addr            = test_active ? test_addr : f_addr;
  assign m_din             = test_active ? test_data : {enc_check, f_wdata};

  // Hold functional outputs from the second isolated cycle
  // A functional read accepted at the edge that isolates the memory still returns its data.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_hold_q <= 1'b0;
    end else begin
      out_hold_q <= test_active;
    end
  end

  assign out_hold = test_active && out_hold_q;
  assign f_rdata = out_hold ? {S72_FDW{1'b0}} : dec_data;
  assign f_flags[FLAG_SEC] = !out_hold && dec_sec;
  assign f_flags[FLAG_DED] = !out_hold && dec_ded;

  // Return the INTEST response. The encoder's data bits are its input, the stimulus, so
  // the cluster returns those itself and the collar adds only the decoder data.
  assign intest_resp[S72_FDW-1:0] = {S72_FDW{intest_sel && intest_select}} & dec_data;
  assign intest_resp[S72_DW-1:S72_FDW] = !intest_sel ? {S72_CHECK_W{1'b0}} :
      intest_select ? {{FLAG_PAD_W{1'b0}}, dec_ded, dec_sec} : enc_check;

endmodule
