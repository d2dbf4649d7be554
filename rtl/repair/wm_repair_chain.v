// Repair chain of one cluster

module wm_repair_chain (
    clk,
    rst_n,
    ch_req,
    ch_write,
    ch_mem,
    ch_wdata,
    ch_ack,
    ch_rdata,
    ch_iso,
    ch_seg,
    ch_pending
);

  parameter integer SHAPE = 0;
  parameter integer NMEM = 8;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_repair.vh"

  localparam integer SEG_W = wm_seg_w(SHAPE);
  localparam integer MEM_W = (NMEM > 1) ? $clog2(NMEM) : 1;
  localparam integer LAST_MEM_I = NMEM - 1;
  localparam [MEM_W-1:0] LAST_MEM = LAST_MEM_I[MEM_W-1:0];
  localparam integer BIT_W = $clog2(SEG_W);
  localparam integer LAST_BIT_I = SEG_W - 1;
  localparam [BIT_W-1:0] LAST_BIT = LAST_BIT_I[BIT_W-1:0];

  // VALID bit of every spare field
  function [SEG_W-1:0] valid_mask;
    input integer shape;
    integer spare;
    begin
      valid_mask = {SEG_W{1'b0}};
      for (spare = 0; spare < wm_shape_spare_rows(shape); spare = spare + 1) begin
        valid_mask[wm_seg_row_lsb(shape, spare)+SPF_VALID] = 1'b1;
      end
      for (spare = 0; spare < wm_shape_spare_cols(shape); spare = spare + 1) begin
        valid_mask[wm_seg_col_lsb(shape, spare)+SPF_VALID] = 1'b1;
      end
    end
  endfunction

  localparam [SEG_W-1:0] VALID_MASK = valid_mask(SHAPE);

  localparam integer ROT_W = 2;
  localparam [ROT_W-1:0] ROT_IDLE = 2'd0;
  localparam [ROT_W-1:0] ROT_CLEAR = 2'd1;
  localparam [ROT_W-1:0] ROT_FILL = 2'd2;
  localparam [ROT_W-1:0] ROT_MERGE = 2'd3;

  input clk;
  input rst_n;
  input ch_req;
  input ch_write;
  input [CMD_IDX_W-1:0] ch_mem;
  input [SEG_MAX_W-1:0] ch_wdata;
  output ch_ack;
  output [SEG_MAX_W-1:0] ch_rdata;
  input [NMEM-1:0] ch_iso;
  output [NMEM*SEG_MAX_W-1:0] ch_seg;
  output [NMEM-1:0] ch_pending;

  reg  [   ROT_W-1:0] rot_state_q;
  reg  [   BIT_W-1:0] rot_bit_q;
  reg  [   MEM_W-1:0] rot_mem_q;
  reg                 rot_write_q;
  reg                 rot_iso_q;
  reg                 rot_ack_q;
  wire [    NMEM-1:0] rot_pending;
  wire [    NMEM-1:0] rot_in_ring;
  wire [      NMEM:0] seg_link;
  wire [   SEG_W-1:0] window_q;
  wire                chain_top;
  wire                chain_out;

  wire                accessing = rot_state_q == ROT_FILL || rot_state_q == ROT_MERGE;
  wire                turn_end = rot_bit_q == LAST_BIT;

  // Start once the target memory is isolated
  // The isolation is registered first, because test_active is a net of hundreds of loads in
  // the collars. A request is never started from the isolation of the request before it.
  wire                rot_start = ch_req && rot_state_q == ROT_IDLE && !rot_ack_q && rot_iso_q;
  wire [MAX_MEMS-1:0] iso_pad;

  // Widen the isolation to the index range
  generate
    if (NMEM < MAX_MEMS) begin : g_iso_pad
      assign iso_pad = {{(MAX_MEMS - NMEM) {1'b0}}, ch_iso};
    end else begin : g_iso_full
      assign iso_pad = ch_iso;
    end
  endgenerate

  // Rotation control
  // Reset starts a clearing pass that shifts zeros through every segment, one turn of L cycles
  // per memory, with rot_mem_q counting the turns. An access fills the window from its target
  // in one turn and merges it back in the next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_state_q <= ROT_CLEAR;
      rot_bit_q   <= {BIT_W{1'b0}};
      rot_mem_q   <= {MEM_W{1'b0}};
      rot_iso_q   <= 1'b0;
      rot_ack_q   <= 1'b0;
    end else begin
      rot_iso_q <= ch_req && !rot_ack_q && iso_pad[ch_mem];
      rot_ack_q <= rot_state_q == ROT_MERGE && turn_end;
      if (rot_state_q != ROT_IDLE) rot_bit_q <= turn_end ? {BIT_W{1'b0}} : rot_bit_q + 1'b1;

      case (rot_state_q)
        ROT_IDLE: begin
          if (rot_start) begin
            rot_state_q <= ROT_FILL;
            rot_mem_q   <= ch_mem[MEM_W-1:0];
          end
        end
        ROT_CLEAR: begin
          if (turn_end) begin
            rot_mem_q <= rot_mem_q + 1'b1;
            if (rot_mem_q == LAST_MEM) rot_state_q <= ROT_IDLE;
          end
        end
        ROT_FILL: begin
          if (turn_end) rot_state_q <= ROT_MERGE;
        end
        default: begin
          if (turn_end) rot_state_q <= ROT_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rot_start) rot_write_q <= ch_write;
  end

  // Pending flags, set by a write that leaves a spare VALID and PENDING
  wire [SEG_W-1:0] wdata = ch_wdata[SEG_W-1:0];
  wire             wdata_pending = |(wdata & (wdata >> SPF_PENDING) & VALID_MASK);
  wire             write_end = rot_state_q == ROT_MERGE && turn_end && rot_write_q;

  // Segments from the top of the chain down to its output
  assign seg_link[NMEM] = chain_top;

  genvar m;
  generate
    for (m = 0; m < NMEM; m = m + 1) begin : g_seg
      localparam [MEM_W-1:0] INDEX = m;
      wire [SEG_W-1:0] seg_q;

      reg              pending_q;

      assign rot_in_ring[m] = rot_state_q == ROT_CLEAR || (accessing && rot_mem_q == INDEX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
        end else if (write_end && rot_mem_q == INDEX) begin
          pending_q <= wdata_pending;
        end
      end

      assign rot_pending[m] = pending_q;

      wm_repair_seg #(
          .WIDTH     (SEG_W),
          .VALID_MASK(VALID_MASK)
      ) u_seg (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_ring (rot_in_ring[m]),
          .link_in (seg_link[m+1]),
          .link_out(seg_link[m]),
          .seg     (seg_q)
      );

      if (SEG_W < SEG_MAX_W) begin : g_pad
        assign ch_seg[m*SEG_MAX_W+:SEG_MAX_W] = {{(SEG_MAX_W - SEG_W) {1'b0}}, seg_q};
      end else begin : g_full
        assign ch_seg[m*SEG_MAX_W+:SEG_MAX_W] = seg_q;
      end
    end
  endgenerate

  assign chain_out = seg_link[0];

  // Merge the write as the old segment leaves the window
  // A write holds the window still, so its old segment can be read while the merge runs, and a
  // read recirculates the window instead.
  wire merge_bit = rot_write_q ? wdata[rot_bit_q] : window_q[0];

  assign chain_top = rot_state_q == ROT_MERGE && merge_bit;

  // Merge window
  wire window_fill = rot_state_q == ROT_FILL;

  wm_gated_reg #(
      .WIDTH    (SEG_W),
      .HAS_RESET(0)
  ) u_window (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (window_fill || (rot_state_q == ROT_MERGE && !rot_write_q)),
      .d    ({window_fill ? chain_out : window_q[0], window_q[SEG_W-1:1]}),
      .q    (window_q)
  );

  assign ch_ack     = rot_ack_q;
  assign ch_pending = rot_pending;

  generate
    if (SEG_W < SEG_MAX_W) begin : g_rdata_pad
      assign ch_rdata = {{(SEG_MAX_W - SEG_W) {1'b0}}, window_q};
      wire [SEG_MAX_W-SEG_W-1:0] wdata_unused = ch_wdata[SEG_MAX_W-1:SEG_W];
    end else begin : g_rdata_full
      assign ch_rdata = window_q;
    end
  endgenerate

endmodule
