// T128 collar

module wm_collar_t128 #(
    parameter integer INFIELD = 0
) (
    input          clk,
    input          rst_n,
    input  [ 12:0] sp_word,
    input  [ 10:0] sp_held,
    input  [  3:0] col_index,
    input  [127:0] iosel,
    input  [127:0] iosel_n,
    input          hold_safe,
    input          hold_clamp,
    input          hold_intest,
    input  [  1:0] clamp_en,
    input          seg_iso,
    input          keep_iso,
    output         col_fail,
    output         col_bit0,
    output         test_active,

    // Functional read and write ports
    input          f_re,
    input  [  8:0] f_raddr,
    output [127:0] f_rdata,
    input          f_we,
    input  [  8:0] f_waddr,
    input  [127:0] f_wdata,

    // Macro read and write ports
    output [  1:0] m_ren,
    output [  8:0] m_raddr,
    input  [127:0] m_dout,
    output [  1:0] m_wen,
    output [  8:0] m_waddr,
    output [127:0] m_din
);

  `include "wm_shapes.vh"

  localparam integer CELL_READ = 0;
  localparam integer CELL_WRITE = 1;

  // Bits of each port's enable pair. A one-bit port here would name the net that drives
  // the block's output port, and synthesis then adds a buffer to that port.
  localparam integer EN_PORT = 0;
  localparam integer EN_CKEN = 1;

  wire               col_held;
  wire               col_keep;
  wire               dout_parity;
  wire               col_en;
  wire               col_clamp;
  wire               col_clamp_re;
  wire               col_clamp_we;
  wire               test_rd;
  wire               test_wr;
  wire [T128_AW-1:0] test_addr;
  wire [T128_DW-1:0] test_data;
  reg                out_hold_q;
  wire               out_hold;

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
  assign col_clamp    = hold_clamp && !hold_safe && !hold_intest;
  assign col_clamp_re = col_clamp && clamp_en[CELL_READ];
  assign col_clamp_we = col_clamp && clamp_en[CELL_WRITE];
  assign test_active  = col_en || col_held || seg_iso || col_keep;

  // Test path
  wm_collar_test #(
      .AW        (T128_AW),
      .DW        (T128_DW),
      .CLASS_MASK(T128_CLASS_MASK),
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
      .read_port_other(col_clamp_re),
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

  // Drive the read port
  assign m_ren[EN_PORT] = test_active ? (test_rd || col_clamp_re) : f_re;
  assign m_ren[EN_CKEN] = m_ren[EN_PORT];
  assign m_raddr        = test_active ? test_addr : f_raddr;

  // Drive the write port
  assign m_wen[EN_PORT] = test_active ? (test_wr || col_clamp_we) : f_we;
  assign m_wen[EN_CKEN] = m_wen[EN_PORT];
  assign m_waddr        = test_active ? test_addr : f_waddr;
  assign m_din          = test_active ? test_data : f_wdata;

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
  assign f_rdata  = out_hold ? {T128_DW{1'b0}} : m_dout;

endmodule
