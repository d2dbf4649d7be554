// Diagnosis FIFO and bit readout

module wm_diag #(
    parameter integer NMEM = 1,
    parameter integer MAXS = 1,
    parameter integer AW   = 11
) (
    input             clk,
    input             rst_n,
    input             run_start,
    input             batch_start,
    input             cfg_stop_on_fail,
    input  [    15:0] cfg_diag_start,
    input  [     4:0] lag_elem,
    input  [     2:0] lag_op,
    input  [  AW-1:0] lag_addr,
    input  [NMEM-1:0] lag_fail_map,
    input  [NMEM-1:0] ret_fail,
    input             eng_stopped,
    output            diag_fill_stop,
    input             fifo_pop,
    output [    18:0] diag_head,
    output            diag_head_valid,
    output [    15:0] diag_map,
    output [     2:0] diag_count,
    output            diag_overflow,
    output            diag_filled,
    output [    15:0] diag_dropped,
    output            overflow_evt,
    input             readout_go,
    input  [     3:0] readout_collar,
    input  [     1:0] readout_window,
    output            readout_busy,
    output [    31:0] readout_data,
    output [    15:0] iosel_group,
    output [     7:0] iosel_bit
);

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"

  localparam integer LATENCY = MAXS + 3;
  localparam integer PTR_W = 2;
  localparam integer COUNT_W = 3;
  localparam integer ENTRY_W = ELEM_IDX_W + OP_IDX_W + AW + NMEM;
  localparam integer HOLD_W = 3;
  localparam integer BIT_W = 5;
  localparam integer WINDOW_W = 32;
  localparam [COUNT_W-1:0] FIFO_FULL = FIFO_DEPTH[COUNT_W-1:0];
  localparam [HOLD_W-1:0] HOLD_LAST = LATENCY[HOLD_W-1:0] - 1'b1;
  localparam [DROP_W-1:0] DROP_MAX = {DROP_W{1'b1}};

  // Count failing cycles up to the start point
  wire                diag_fail = |lag_fail_map;
  reg                 diag_filled_q;
  wire [DIAG_N_W-1:0] diag_skip_q;
  wire                diag_skipping = |diag_skip_q[DIAG_N_W-1:1];
  wire                diag_log = diag_fail & ~diag_filled_q & ~diag_skipping;

  wm_gated_reg #(
      .WIDTH    (DIAG_N_W),
      .HAS_RESET(1)
  ) u_skip (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (batch_start | (diag_fail & ~diag_filled_q & diag_skipping)),
      .d    (batch_start ? cfg_diag_start : diag_skip_q - 1'b1),
      .q    (diag_skip_q)
  );

  // Decide push, pop, drop and fill
  reg  [  PTR_W-1:0] diag_wr_ptr_q;
  reg  [  PTR_W-1:0] diag_rd_ptr_q;
  reg  [COUNT_W-1:0] diag_count_q;
  reg                diag_overflow_q;
  wire               diag_empty = diag_count_q == {COUNT_W{1'b0}};
  wire               diag_full = diag_count_q == FIFO_FULL;
  wire               diag_pop = fifo_pop & ~diag_empty;
  wire               diag_push = diag_log & (~diag_full | diag_pop);
  wire               diag_drop = diag_log & ~diag_push;
  wire [COUNT_W-1:0] diag_count_d = diag_count_q + {2'b00, diag_push} - {2'b00, diag_pop};
  wire               diag_fill = diag_push & cfg_stop_on_fail & (diag_count_d == FIFO_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_wr_ptr_q   <= {PTR_W{1'b0}};
      diag_rd_ptr_q   <= {PTR_W{1'b0}};
      diag_count_q    <= {COUNT_W{1'b0}};
      diag_overflow_q <= 1'b0;
      diag_filled_q   <= 1'b0;
    end else if (run_start) begin
      diag_wr_ptr_q   <= {PTR_W{1'b0}};
      diag_rd_ptr_q   <= {PTR_W{1'b0}};
      diag_count_q    <= {COUNT_W{1'b0}};
      diag_overflow_q <= 1'b0;
      diag_filled_q   <= 1'b0;
    end else begin
      if (diag_push) diag_wr_ptr_q <= diag_wr_ptr_q + 1'b1;
      if (diag_pop) diag_rd_ptr_q <= diag_rd_ptr_q + 1'b1;
      diag_count_q <= diag_count_d;
      if (diag_drop) diag_overflow_q <= 1'b1;
      if (diag_fill) diag_filled_q <= 1'b1;
    end
  end

  // Count dropped entries
  wire [DROP_W-1:0] diag_dropped_q;

  wm_gated_reg #(
      .WIDTH    (DROP_W),
      .HAS_RESET(1)
  ) u_dropped (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (run_start | (diag_drop & (diag_dropped_q != DROP_MAX))),
      .d    (run_start ? {DROP_W{1'b0}} : diag_dropped_q + 1'b1),
      .q    (diag_dropped_q)
  );

  // Stage the pushed entry for the latch entries
  // The entries are latches, open in the high phase after the push edge, so their data comes
  // from this register, which loads on that edge and holds until the next push.
  wire [           ENTRY_W-1:0] diag_entry_in = {lag_op, lag_elem, lag_addr, lag_fail_map};
  wire [           ENTRY_W-1:0] diag_entry_q;
  wire [FIFO_DEPTH*ENTRY_W-1:0] diag_entries;

  wm_gated_reg #(
      .WIDTH    (ENTRY_W),
      .HAS_RESET(0)
  ) u_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (diag_push),
      .d    (diag_entry_in),
      .q    (diag_entry_q)
  );

  // Store the entries
  genvar entry;
  generate
    for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin : g_entry
      wm_latch_reg #(
          .WIDTH(ENTRY_W)
      ) u_entry (
          .clk(clk),
          .en (diag_push && (diag_wr_ptr_q == entry)),
          .d  (diag_entry_q),
          .q  (diag_entries[entry*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // Show the head
  reg     [ ENTRY_W-1:0] diag_head_entry;
  reg     [  MAX_AW-1:0] diag_head_addr;
  reg     [MAX_MEMS-1:0] diag_head_map;
  integer                slot;

  always @(*) begin
    diag_head_entry = {ENTRY_W{1'b0}};
    for (slot = 0; slot < FIFO_DEPTH; slot = slot + 1) begin
      if (diag_rd_ptr_q == slot[PTR_W-1:0]) diag_head_entry = diag_entries[slot*ENTRY_W+:ENTRY_W];
    end
    if (diag_empty) diag_head_entry = {ENTRY_W{1'b0}};
    diag_head_addr          = {MAX_AW{1'b0}};
    diag_head_addr[AW-1:0]  = diag_head_entry[NMEM+:AW];
    diag_head_map           = {MAX_MEMS{1'b0}};
    diag_head_map[NMEM-1:0] = diag_head_entry[NMEM-1:0];
  end

  assign diag_head       = {diag_head_entry[ENTRY_W-1-:OP_IDX_W+ELEM_IDX_W], diag_head_addr};
  assign diag_head_valid = ~diag_empty;
  assign diag_map        = diag_head_map;
  assign diag_count      = diag_count_q;
  assign diag_overflow   = diag_overflow_q;
  assign diag_filled     = diag_filled_q;
  assign diag_dropped    = diag_dropped_q;
  assign overflow_evt    = diag_drop;
  assign diag_fill_stop  = diag_fill;

  // Sweep the I/O select over the window
  reg               ro_busy_q;
  reg  [ BIT_W-1:0] ro_bit_q;
  reg  [HOLD_W-1:0] ro_hold_q;
  wire              ro_sample = ro_busy_q & (ro_hold_q == HOLD_LAST);
  wire              ro_start = readout_go & eng_stopped & ~ro_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_busy_q <= 1'b0;
    end else if (!eng_stopped) begin
      ro_busy_q <= 1'b0;
    end else if (ro_start) begin
      ro_busy_q <= 1'b1;
    end else if (ro_sample && ro_bit_q == {BIT_W{1'b1}}) begin
      ro_busy_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_bit_q  <= {BIT_W{1'b0}};
      ro_hold_q <= {HOLD_W{1'b0}};
    end else if (ro_start) begin
      ro_bit_q  <= {BIT_W{1'b0}};
      ro_hold_q <= {HOLD_W{1'b0}};
    end else if (ro_sample) begin
      ro_hold_q <= {HOLD_W{1'b0}};
      ro_bit_q  <= ro_bit_q + 1'b1;
    end else if (ro_busy_q) begin
      ro_hold_q <= ro_hold_q + 1'b1;
    end
  end

  // Pick the chosen collar's fail bit
  reg [MAX_MEMS-1:0] ro_fail_ext;

  always @(*) begin
    ro_fail_ext           = {MAX_MEMS{1'b0}};
    ro_fail_ext[NMEM-1:0] = ret_fail;
  end

  wire                ro_fail_bit = ro_fail_ext[readout_collar];

  // Shift the fail bits in from the top, so bit j lands at j after the sweep
  wire [WINDOW_W-1:0] ro_data_q;

  wm_gated_reg #(
      .WIDTH    (WINDOW_W),
      .HAS_RESET(1)
  ) u_readout (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (run_start | ro_sample),
      .d    (run_start ? {WINDOW_W{1'b0}} : {ro_fail_bit, ro_data_q[WINDOW_W-1:1]}),
      .q    (ro_data_q)
  );

  // Decode the I/O select as groups of eight and a bit within the group, all ones outside a
  // sweep. The controller forms the per-I/O mask once from both halves.
  localparam integer GROUP_W = 8;
  localparam integer NUM_GROUPS = MAX_DW / GROUP_W;
  localparam integer GROUP_IDX_W = 4;
  localparam integer GROUP_BIT_W = 3;

  wire    [GROUP_IDX_W-1:0] ro_group = {readout_window, ro_bit_q[BIT_W-1:GROUP_BIT_W]};
  reg     [ NUM_GROUPS-1:0] ro_group_sel;
  reg     [    GROUP_W-1:0] ro_bit_sel;
  integer                   io;

  always @(*) begin
    for (io = 0; io < NUM_GROUPS; io = io + 1) begin
      ro_group_sel[io] = ~ro_busy_q | (ro_group == io[GROUP_IDX_W-1:0]);
    end
    for (io = 0; io < GROUP_W; io = io + 1) begin
      ro_bit_sel[io] = ~ro_busy_q | (ro_bit_q[GROUP_BIT_W-1:0] == io[GROUP_BIT_W-1:0]);
    end
  end

  assign readout_busy = ro_busy_q;
  assign readout_data = ro_data_q;
  assign iosel_group  = ro_group_sel;
  assign iosel_bit    = ro_bit_sel;

endmodule
