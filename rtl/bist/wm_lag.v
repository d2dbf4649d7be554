// Lagging op counters

module wm_lag #(
    parameter integer SHAPE = 0,
    parameter integer NMEM  = 1,
    parameter integer MAXS  = 1,
    parameter integer AW    = 11
) (
    input             clk,
    input             rst_n,
    input             batch_start,
    input  [     1:0] cfg_order,
    input  [     1:0] eng_op,
    input             eng_check,
    input  [     4:0] eng_elem,
    input  [     2:0] eng_last_op,
    input             eng_down,
    input  [NMEM-1:0] eng_mask,
    input  [NMEM-1:0] ret_fail,
    output [     4:0] lag_elem,
    output [     2:0] lag_op,
    output [  AW-1:0] lag_addr,
    output [NMEM-1:0] lag_fail_map,
    output            lag_slot,
    output            lag_ahead
);

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"

  // The counters step one cycle before the fail bit arrives, so the markers wait MAXS+2 cycles.
  localparam integer IS_ROM = (SHAPE == SHAPE_R32) ? 1 : 0;
  localparam integer DEPTH = MAXS + 2;

  // Delay the op kind
  reg  [DEPTH-1:0] lag_access_q;
  reg  [DEPTH-1:0] lag_read_q;
  reg              lag_read_now_q;

  wire             lag_access_in = (eng_op == OP_READ) | (eng_op == OP_WRITE) | eng_check;
  wire             lag_read_in = eng_op == OP_READ;
  wire             lag_step = lag_access_q[DEPTH-1];

  // A ROM controller issues no writes, so its only access that is not a read is the signature
  // check. Its fail returns like that of a read and is named one element past the last, op 0
  // and address 0.
  wire             lag_check_step = (IS_ROM != 0) & lag_step & ~lag_read_q[DEPTH-1];
  wire             lag_read_slot = (IS_ROM != 0) ? lag_step : lag_read_q[DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_access_q   <= {DEPTH{1'b0}};
      lag_read_q     <= {DEPTH{1'b0}};
      lag_read_now_q <= 1'b0;
    end else begin
      lag_access_q   <= {lag_access_q[DEPTH-2:0], lag_access_in};
      lag_read_q     <= {lag_read_q[DEPTH-2:0], lag_read_in};
      lag_read_now_q <= lag_read_slot;
    end
  end

  // Follow the issue counters
  reg lag_live_q;
  reg [ELEM_IDX_W-1:0] lag_elem_q;
  reg [OP_IDX_W-1:0] lag_op_q;
  reg [OP_IDX_W-1:0] lag_last_q;
  reg lag_down_q;
  wire [AW-1:0] lag_count_q;

  wire lag_at_end = ~lag_live_q | ((lag_op_q == lag_last_q) & (lag_count_q == {AW{~lag_down_q}}));
  wire lag_first = lag_step & lag_at_end;
  wire lag_wrap = lag_step & ~lag_at_end & (lag_op_q == lag_last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_live_q <= 1'b0;
    end else if (batch_start) begin
      lag_live_q <= 1'b0;
    end else if (lag_first) begin
      lag_live_q <= 1'b1;
    end
  end

  // Count the returning op of the element
  // The op index has a reset because its clear at the first op maps to logic that feeds the
  // flop's own output on two paths, which a gate-level run that starts from X cannot resolve.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_op_q <= {OP_IDX_W{1'b0}};
    end else if (lag_first && !batch_start) begin
      lag_op_q <= {OP_IDX_W{1'b0}};
    end else if (lag_step && !batch_start) begin
      lag_op_q <= lag_wrap ? {OP_IDX_W{1'b0}} : lag_op_q + 1'b1;
    end
  end

  // Load the element at its first returning op
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_last_q <= {OP_IDX_W{1'b0}};
    end else if (lag_first && !batch_start) begin
      lag_last_q <= eng_last_op;
    end
  end

  always @(posedge clk) begin
    if (lag_first && !batch_start) begin
      lag_elem_q <= eng_elem;
      lag_down_q <= eng_down;
    end
  end

  wire [AW-1:0] lag_count_d = lag_first ? {AW{eng_down & ~lag_check_step}} :
      (lag_down_q ? lag_count_q - 1'b1 : lag_count_q + 1'b1);

  wm_gated_reg #(
      .WIDTH    (AW),
      .HAS_RESET(0)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lag_first | lag_wrap),
      .d    (lag_count_d),
      .q    (lag_count_q)
  );

  // Name the returning op
  wm_addr_gen #(
      .SHAPE(SHAPE),
      .AW   (AW)
  ) u_addr_gen (
      .ag_count(lag_count_q),
      .ag_order(cfg_order),
      .ag_addr (lag_addr)
  );

  assign lag_elem     = lag_elem_q;
  assign lag_op       = lag_op_q;
  assign lag_fail_map = ret_fail & eng_mask & {NMEM{lag_read_now_q}};
  assign lag_slot     = lag_read_now_q;

  // Flag an op issued in the last MAXS cycles, which can still be ahead of the farthest collar
  generate
    if (MAXS > 1) begin : g_ahead_deep
      assign lag_ahead = lag_access_in | (|lag_access_q[MAXS-2:0]);
    end else begin : g_ahead_next
      assign lag_ahead = lag_access_in;
    end
  endgenerate

endmodule
