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
    ch_seg
);

  parameter integer SHAPE = 0;
  parameter integer NMEM = 8;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_repair.vh"

  localparam integer SEG_W = wm_seg_w(SHAPE);
  localparam integer LAST = NMEM - 1;
  localparam [CMD_IDX_W-1:0] LAST_MEM = LAST[CMD_IDX_W-1:0];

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
  localparam [ROT_W-1:0] ROT_PRIME = 2'd1;
  localparam [ROT_W-1:0] ROT_WALK = 2'd2;
  localparam [ROT_W-1:0] ROT_CLOSE = 2'd3;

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

  reg  [     ROT_W-1:0] rot_state_q;
  reg                   rot_ack_q;
  reg  [ CMD_IDX_W-1:0] rot_cursor_q;
  reg  [ CMD_IDX_W-1:0] rot_mem_q;
  reg                   rot_write_q;
  reg                   rot_window_hit_q;
  reg                   rot_clear_q;
  reg                   rot_iso_q;
  reg  [      NMEM-1:0] rot_inc_q;
  wire [  MAX_MEMS-1:0] rot_target;
  wire                  rot_start;
  wire                  rot_shift;
  wire [NMEM*SEG_W-1:0] seg_q;
  wire [NMEM*SEG_W-1:0] seg_link;
  wire [     SEG_W-1:0] chain_out;
  wire [     SEG_W-1:0] chain_top;
  wire [     SEG_W-1:0] window_q;
  wire [  MAX_MEMS-1:0] iso_pad;
  wire [  MAX_MEMS-1:0] inc_pad;

  // Widen the memory vectors to the index range
  generate
    if (NMEM < MAX_MEMS) begin : g_idx_pad
      assign iso_pad = {{(MAX_MEMS - NMEM) {1'b0}}, ch_iso};
      assign inc_pad = {{(MAX_MEMS - NMEM) {1'b0}}, rot_inc_q};
      wire [MAX_MEMS-NMEM-1:0] target_unused = rot_target[MAX_MEMS-1:NMEM];
    end else begin : g_idx_full
      assign iso_pad = ch_iso;
      assign inc_pad = rot_inc_q;
    end
  endgenerate

  // Start once the target memory is isolated
  // The isolation is registered first, because test_active is a net of hundreds of loads in
  // the collars. A request is never started from the isolation of the request before it.
  assign rot_start  = ch_req && rot_state_q == ROT_IDLE && !rot_ack_q && rot_iso_q;

  assign rot_target = {{(MAX_MEMS - 1) {1'b0}}, 1'b1} << ch_mem;

  // Rotation control
  // The window is one more place in the ring, so a rotation takes one shift per included segment
  // and one more. The cursor walks every memory and shifts at each included one, which brings
  // the segment of the memory under the cursor to the chain output as the cursor reaches it.
  // Reset starts a clearing rotation through every segment, because only the VALID bits have a
  // reset flop. An access after reset therefore waits for it, NMEM + 2 cycles at most.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_state_q      <= ROT_WALK;
      rot_ack_q        <= 1'b0;
      rot_cursor_q     <= {CMD_IDX_W{1'b0}};
      rot_mem_q        <= {CMD_IDX_W{1'b0}};
      rot_write_q      <= 1'b0;
      rot_window_hit_q <= 1'b0;
      rot_inc_q        <= {NMEM{1'b1}};
      rot_clear_q      <= 1'b1;
      rot_iso_q        <= 1'b0;
    end else begin
      rot_iso_q <= ch_req && !rot_ack_q && iso_pad[ch_mem];
      rot_ack_q <= rot_state_q == ROT_CLOSE && !rot_clear_q;
      if (rot_shift) rot_window_hit_q <= rot_state_q == ROT_WALK && rot_cursor_q == rot_mem_q;

      case (rot_state_q)
        ROT_IDLE: begin
          if (rot_start) begin
            rot_state_q <= ROT_PRIME;
            rot_mem_q   <= ch_mem;
            rot_write_q <= ch_write;
            rot_inc_q   <= rot_target[NMEM-1:0];
          end
        end
        ROT_PRIME: begin
          rot_state_q  <= ROT_WALK;
          rot_cursor_q <= {CMD_IDX_W{1'b0}};
          rot_inc_q    <= rot_inc_q | ch_iso;
        end
        ROT_WALK: begin
          if (rot_cursor_q == LAST_MEM) rot_state_q <= ROT_CLOSE;
          rot_cursor_q <= rot_cursor_q + 1'b1;
        end
        default: begin
          rot_state_q <= ROT_IDLE;
          rot_clear_q <= 1'b0;
        end
      endcase
    end
  end

  assign rot_shift = (rot_state_q == ROT_WALK && inc_pad[rot_cursor_q]) || rot_state_q == ROT_CLOSE;

  // Segments from the top of the chain down to its output
  // Link m is the value that enters segment m, from the nearest included segment above it.
  assign seg_link[LAST*SEG_W+:SEG_W] = chain_top;

  genvar m;
  generate
    for (m = 0; m < NMEM; m = m + 1) begin : g_seg
      wire [SEG_W-1:0] link_out;

      wm_repair_seg #(
          .WIDTH     (SEG_W),
          .VALID_MASK(VALID_MASK)
      ) u_seg (
          .clk     (clk),
          .rst_n   (rst_n),
          .shift   (rot_shift),
          .in_ring (rot_inc_q[m]),
          .link_in (seg_link[m*SEG_W+:SEG_W]),
          .link_out(link_out),
          .seg     (seg_q[m*SEG_W+:SEG_W])
      );

      if (m > 0) begin : g_link
        assign seg_link[(m-1)*SEG_W+:SEG_W] = link_out;
      end else begin : g_out
        assign chain_out = link_out;
      end

      if (SEG_W < SEG_MAX_W) begin : g_pad
        assign ch_seg[m*SEG_MAX_W+:SEG_MAX_W] = {
          {(SEG_MAX_W - SEG_W) {1'b0}}, seg_q[m*SEG_W+:SEG_W]
        };
      end else begin : g_full
        assign ch_seg[m*SEG_MAX_W+:SEG_MAX_W] = seg_q[m*SEG_W+:SEG_W];
      end
    end
  endgenerate

  // Merge the write as the target leaves the window
  assign chain_top = rot_clear_q ? {SEG_W{1'b0}} :
      (rot_window_hit_q && rot_write_q) ? ch_wdata[SEG_W-1:0] : window_q;

  // Merge window
  // The prime step copies the target alone into the window. That copy rides the rotation as the
  // ring's spare place and is back in the window at the end, so the window returns the segment
  // as it was before the access.
  wm_gated_reg #(
      .WIDTH    (SEG_W),
      .HAS_RESET(0)
  ) u_window (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rot_state_q == ROT_PRIME || rot_shift),
      .d    (chain_out),
      .q    (window_q)
  );

  assign ch_ack = rot_ack_q;

  generate
    if (SEG_W < SEG_MAX_W) begin : g_rdata_pad
      assign ch_rdata = {{(SEG_MAX_W - SEG_W) {1'b0}}, window_q};
      wire [SEG_MAX_W-SEG_W-1:0] wdata_unused = ch_wdata[SEG_MAX_W-1:SEG_W];
    end else begin : g_rdata_full
      assign ch_rdata = window_q;
    end
  endgenerate

endmodule
