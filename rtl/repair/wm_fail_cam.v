// Fail CAM

module wm_fail_cam (
    clk,
    rst_n,
    cam_clear,
    cam_cell_valid,
    cmp_row,
    cmp_io,
    s2_row,
    s2_io,
    cam_overflow,
    cam_empty,
    cam_ent_row,
    cam_slot_io,
    cam_slot_valid,
    cam_ent_must,
    cam_col_io,
    cam_col_valid,
    cam_row_eq_q,
    cam_slot_eq_q,
    cam_col_eq_q
);

  parameter integer SHAPE = 0;

  `include "wm_shapes.vh"
  `include "wm_repair.vh"

  localparam integer R = wm_shape_spare_rows(SHAPE);
  localparam integer C = wm_shape_spare_cols(SHAPE);
  localparam integer RW = wm_shape_row_w(SHAPE);
  localparam integer NRE = R + R * C;
  localparam integer NPOS = NRE * C;

  input clk;
  input rst_n;
  input cam_clear;
  input cam_cell_valid;
  input [RW-1:0] cmp_row;
  input [IO_IDX_W-1:0] cmp_io;
  input [RW-1:0] s2_row;
  input [IO_IDX_W-1:0] s2_io;
  output cam_overflow;
  output cam_empty;
  output [NRE*RW-1:0] cam_ent_row;
  output [NPOS*IO_IDX_W-1:0] cam_slot_io;
  output [NPOS-1:0] cam_slot_valid;
  output [NRE-1:0] cam_ent_must;
  output [C*IO_IDX_W-1:0] cam_col_io;
  output [C-1:0] cam_col_valid;
  output [NRE-1:0] cam_row_eq_q;
  output [NPOS-1:0] cam_slot_eq_q;
  output [C-1:0] cam_col_eq_q;

  function automatic at_least;
    input [NRE-1:0] vec;
    input integer count;
    integer i;
    integer ones;
    begin
      ones = 0;
      for (i = 0; i < NRE; i = i + 1) ones = ones + vec[i];
      at_least = ones >= count;
    end
  endfunction

  reg [NPOS-1:0] cam_slot_valid_q;
  reg [ NRE-1:0] cam_must_q;
  reg [   C-1:0] cam_col_valid_q;
  reg            cam_overflow_q;
  reg            cam_s2_valid_q;
  reg [ NRE-1:0] cam_row_eq_q;
  reg [NPOS-1:0] cam_slot_eq_q;
  reg [   C-1:0] cam_col_eq_q;
  reg [NPOS-1:0] cam_wr_slot;
  reg [NPOS-1:0] cam_clr_slot;
  reg [ NRE-1:0] cam_set_must;

  // Entry views
  reg [ NRE-1:0] cam_ent_valid;
  reg [ NRE-1:0] cam_ent_full;
  reg [ NRE-1:0] cam_row_hit;
  reg [ NRE-1:0] cam_io_held;
  reg [NPOS-1:0] cam_slot_hit;
  reg [ NRE-1:0] cam_alloc;
  reg [NPOS-1:0] cam_first_free;
  reg            cam_free_any;
  reg            cam_lower_full;

  always @(*) begin : cam_views
    integer e;

    cam_slot_hit = cam_slot_valid_q & cam_slot_eq_q;
    for (e = 0; e < NRE; e = e + 1) begin
      cam_ent_valid[e] = cam_must_q[e] | (|cam_slot_valid_q[e*C+:C]);
      cam_ent_full[e]  = &cam_slot_valid_q[e*C+:C];
      cam_row_hit[e]   = cam_ent_valid[e] & cam_row_eq_q[e];
      cam_io_held[e]   = |cam_slot_hit[e*C+:C];
    end
  end

  // Pick the lowest free entry and slot
  always @(*) begin : cam_pick
    integer e, c;

    cam_free_any = 1'b0;
    for (e = 0; e < NRE; e = e + 1) begin
      cam_alloc[e] = ~cam_ent_valid[e] & ~cam_free_any;
      cam_free_any = cam_free_any | ~cam_ent_valid[e];
    end
    for (e = 0; e < NRE; e = e + 1) begin
      cam_lower_full = 1'b1;
      for (c = 0; c < C; c = c + 1) begin
        cam_first_free[e*C+c] = ~cam_slot_valid_q[e*C+c] & cam_lower_full;
        cam_lower_full        = cam_lower_full & cam_slot_valid_q[e*C+c];
      end
    end
  end

  // Classify the stage-two cell
  wire cam_live = cam_s2_valid_q & ~cam_overflow_q;
  wire cam_on_col = |(cam_col_valid_q & cam_col_eq_q);
  wire cam_on_must_row = |(cam_row_hit & cam_must_q);
  wire cam_repeat = |(cam_row_hit & cam_io_held);
  wire cam_take = cam_live & ~cam_on_col & ~cam_on_must_row & ~cam_repeat;
  wire cam_row_known = |cam_row_hit;
  wire cam_row_full = |(cam_row_hit & cam_ent_full);
  wire cam_col_promote = cam_take & at_least(cam_io_held, R);
  wire cam_row_promote = cam_take & cam_row_known & cam_row_full;
  wire cam_add_io = cam_take & cam_row_known & ~cam_row_full & ~cam_col_promote;
  wire cam_new_row = cam_take & ~cam_row_known & ~cam_col_promote;
  wire cam_overflow_now = (cam_new_row & ~cam_free_any) | (cam_row_promote & at_least(
      cam_must_q, R
  )) | (cam_col_promote & (&cam_col_valid_q));
  wire cam_write = ~cam_overflow_now;

  // Form the writes
  always @(*) begin : cam_writes
    integer e, c;

    for (e = 0; e < NRE; e = e + 1) begin
      cam_set_must[e] = cam_write & cam_row_promote & cam_row_hit[e];
      for (c = 0; c < C; c = c + 1) begin
        cam_wr_slot[e*C+c] = cam_write & ((cam_add_io & cam_row_hit[e] & cam_first_free[e*C+c]) |
            (cam_new_row & cam_alloc[e] & (c == 0)));
        cam_clr_slot[e*C+c] = cam_write & ((cam_col_promote & cam_slot_hit[e*C+c]) |
            (cam_row_promote & cam_row_hit[e]));
      end
    end
  end

  // Push a new must-repair column in at entry zero, the entries filling in order
  wire cam_col_push = cam_write & cam_col_promote;
  wire [(C+1)*IO_IDX_W-1:0] cam_col_shift = {cam_col_io, s2_io};
  wire [C:0] cam_col_valid_shift = {cam_col_valid_q, 1'b1};
  wire [C-1:0] cam_col_valid_d = cam_col_push ? cam_col_valid_shift[C-1:0] : cam_col_valid_q;
  wire unused_col_shift = &{1'b0, cam_col_shift[(C+1)*IO_IDX_W-1:C*IO_IDX_W],
      cam_col_valid_shift[C]};

  wm_gated_reg #(
      .WIDTH    (C * IO_IDX_W),
      .HAS_RESET(0)
  ) u_col_io (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cam_col_push),
      .d    (cam_col_shift[C*IO_IDX_W-1:0]),
      .q    (cam_col_io)
  );

  // Update the flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_slot_valid_q <= {NPOS{1'b0}};
      cam_must_q       <= {NRE{1'b0}};
      cam_col_valid_q  <= {C{1'b0}};
      cam_overflow_q   <= 1'b0;
      cam_s2_valid_q   <= 1'b0;
    end else if (cam_clear) begin
      cam_slot_valid_q <= {NPOS{1'b0}};
      cam_must_q       <= {NRE{1'b0}};
      cam_col_valid_q  <= {C{1'b0}};
      cam_overflow_q   <= 1'b0;
      cam_s2_valid_q   <= 1'b0;
    end else begin
      cam_slot_valid_q <= (cam_slot_valid_q & ~cam_clr_slot) | cam_wr_slot;
      cam_must_q       <= cam_must_q | cam_set_must;
      cam_col_valid_q  <= cam_col_valid_d;
      cam_overflow_q   <= cam_overflow_q | (cam_live & cam_overflow_now);
      cam_s2_valid_q   <= cam_cell_valid;
    end
  end

  // Stage the written cell for the latch entries
  // The entries are latches, open in the high phase after the write edge, so their data comes
  // from this register, which loads on that edge and holds until the next write.
  wire [RW+IO_IDX_W-1:0] cam_wr_cell;

  wm_gated_reg #(
      .WIDTH    (RW + IO_IDX_W),
      .HAS_RESET(0)
  ) u_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (|cam_wr_slot),
      .d    ({s2_row, s2_io}),
      .q    (cam_wr_cell)
  );

  // Store rows with their first I/O
  // Slot zero is only ever written for the entry of the stage-two row, so its row is
  // reloaded with the same value and one clock gate serves both fields.
  genvar ge, gc;

  generate
    for (ge = 0; ge < NRE; ge = ge + 1) begin : g_ent
      wm_latch_reg #(
          .WIDTH(RW + IO_IDX_W)
      ) u_row_io0 (
          .clk(clk),
          .en (cam_wr_slot[ge*C]),
          .d  (cam_wr_cell),
          .q  ({cam_ent_row[ge*RW+:RW], cam_slot_io[ge*C*IO_IDX_W+:IO_IDX_W]})
      );

      // Store the further slots
      for (gc = 1; gc < C; gc = gc + 1) begin : g_slot
        wm_latch_reg #(
            .WIDTH(IO_IDX_W)
        ) u_io (
            .clk(clk),
            .en (cam_wr_slot[ge*C+gc]),
            .d  (cam_wr_cell[IO_IDX_W-1:0]),
            .q  (cam_slot_io[(ge*C+gc)*IO_IDX_W+:IO_IDX_W])
        );
      end
    end
  endgenerate

  // Compare against the entries as they stand after this cycle's write
  // The stage-two write lands at the same edge, so a written field compares the
  // stage-two cell instead of its old value.
  wire cam_same_row = cmp_row == s2_row;
  wire cam_same_io = cmp_io == s2_io;

  always @(posedge clk) begin : cam_compare
    integer e, col;

    for (e = 0; e < NRE; e = e + 1) begin
      cam_row_eq_q[e] <= cam_wr_slot[e*C] ? cam_same_row : cam_ent_row[e*RW+:RW] == cmp_row;
    end
    for (e = 0; e < NPOS; e = e + 1) begin
      cam_slot_eq_q[e] <= cam_wr_slot[e] ? cam_same_io :
          cam_slot_io[e*IO_IDX_W+:IO_IDX_W] == cmp_io;
    end
    for (col = 0; col < C; col = col + 1) begin
      cam_col_eq_q[col] <= cam_col_push ?
          cam_col_shift[col*IO_IDX_W+:IO_IDX_W] == cmp_io :
          cam_col_io[col*IO_IDX_W+:IO_IDX_W] == cmp_io;
    end
  end

  assign cam_overflow   = cam_overflow_q;
  assign cam_empty      = ~(|cam_slot_valid_q) & ~(|cam_must_q) & ~(|cam_col_valid_q);
  assign cam_slot_valid = cam_slot_valid_q;
  assign cam_ent_must   = cam_must_q;
  assign cam_col_valid  = cam_col_valid_q;

endmodule
