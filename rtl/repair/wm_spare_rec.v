// Spare records

module wm_spare_rec (
    clk,
    rst_n,
    rec_clear,
    rec_cell_valid,
    cmp_row,
    cmp_io,
    s2_row,
    s2_io,
    rec_line_row,
    rec_line_io,
    rec_line_test,
    rec_xrow_io,
    rec_xrow_valid,
    rec_xcol_row,
    rec_xcol_valid,
    rec_bad,
    rec_forbid,
    rec_eq_io,
    rec_eq_row
);

  parameter integer SHAPE = 0;

  `include "wm_shapes.vh"
  `include "wm_repair.vh"

  localparam integer R = wm_shape_spare_rows(SHAPE);
  localparam integer C = wm_shape_spare_cols(SHAPE);
  localparam integer RW = wm_shape_row_w(SHAPE);

  input clk;
  input rst_n;
  input rec_clear;
  input rec_cell_valid;
  input [RW-1:0] cmp_row;
  input [IO_IDX_W-1:0] cmp_io;
  input [RW-1:0] s2_row;
  input [IO_IDX_W-1:0] s2_io;
  input [R*RW-1:0] rec_line_row;
  input [C*IO_IDX_W-1:0] rec_line_io;
  input [R+C-1:0] rec_line_test;
  output [R*C*IO_IDX_W-1:0] rec_xrow_io;
  output [R*C-1:0] rec_xrow_valid;
  output [C*R*RW-1:0] rec_xcol_row;
  output [C*R-1:0] rec_xcol_valid;
  output [R+C-1:0] rec_bad;
  output [R*C-1:0] rec_forbid;
  output [C*C-1:0] rec_eq_io;
  output [R*R-1:0] rec_eq_row;

  // Match the arriving cell against the served lines
  reg [R-1:0] rec_row_eq_q;
  reg [C-1:0] rec_io_eq_q;
  reg         rec_s2_valid_q;

  always @(posedge clk) begin : rec_compare
    integer rs, cs;

    for (rs = 0; rs < R; rs = rs + 1) rec_row_eq_q[rs] <= cmp_row == rec_line_row[rs*RW+:RW];
    for (cs = 0; cs < C; cs = cs + 1)
    rec_io_eq_q[cs] <= cmp_io == rec_line_io[cs*IO_IDX_W+:IO_IDX_W];
  end

  // Attribute the cell, lower spare indices winning
  reg [R-1:0] rec_row_win;
  reg [C-1:0] rec_col_win;
  reg         rec_seen;

  always @(*) begin : rec_winner
    integer rs, cs;

    rec_seen = 1'b0;
    for (rs = 0; rs < R; rs = rs + 1) begin
      rec_row_win[rs] = rec_row_eq_q[rs] & ~rec_seen;
      rec_seen        = rec_seen | rec_row_eq_q[rs];
    end
    rec_seen = 1'b0;
    for (cs = 0; cs < C; cs = cs + 1) begin
      rec_col_win[cs] = rec_io_eq_q[cs] & ~rec_seen;
      rec_seen        = rec_seen | rec_io_eq_q[cs];
    end
  end

  wire rec_on_row = |rec_row_eq_q;
  wire rec_on_col = |rec_io_eq_q;
  wire rec_pair = rec_s2_valid_q & rec_on_row & rec_on_col;
  wire rec_xrow = rec_s2_valid_q & rec_on_row & ~rec_on_col & |(rec_row_win & rec_line_test[R-1:0]);
  wire rec_xcol = rec_s2_valid_q & rec_on_col & ~rec_on_row & |(rec_col_win & rec_line_test[R+:C]);

  // Record crossing lines, one more than fits makes the spare bad
  reg [R*C-1:0] rec_xrow_valid_q;
  reg [C*R-1:0] rec_xcol_valid_q;
  reg [R+C-1:0] rec_bad_q;
  reg [R*C-1:0] rec_forbid_q;
  reg [R-1:0] rec_xrow_push;
  reg [C-1:0] rec_xcol_push;
  reg [R+C-1:0] rec_set_bad;
  reg [R*C-1:0] rec_set_forbid;
  wire [R*C-1:0] rec_xrow_valid_d;
  wire [C*R-1:0] rec_xcol_valid_d;
  reg rec_known;

  // Compare the stage-two cell with every stored crossing line
  reg [R*C-1:0] rec_io_same;
  reg [C*R-1:0] rec_row_same;

  always @(*) begin : rec_same
    integer i;

    for (i = 0; i < R * C; i = i + 1) rec_io_same[i] = rec_xrow_io[i*IO_IDX_W+:IO_IDX_W] == s2_io;
    for (i = 0; i < C * R; i = i + 1) rec_row_same[i] = rec_xcol_row[i*RW+:RW] == s2_row;
  end

  // Push a new crossing line in at slot zero, the slots filling in order
  always @(*) begin : rec_update
    integer rs, s, cs;

    for (rs = 0; rs < R; rs = rs + 1) begin
      rec_known = 1'b0;
      for (s = 0; s < C; s = s + 1) begin
        rec_known = rec_known | (rec_xrow_valid_q[rs*C+s] & rec_io_same[rs*C+s]);
      end
      rec_xrow_push[rs] = rec_xrow & rec_row_win[rs] & ~rec_known & ~rec_xrow_valid_q[rs*C+C-1];
      rec_set_bad[rs]   = rec_xrow & rec_row_win[rs] & ~rec_known & rec_xrow_valid_q[rs*C+C-1];
    end
    for (cs = 0; cs < C; cs = cs + 1) begin
      rec_known = 1'b0;
      for (s = 0; s < R; s = s + 1) begin
        rec_known = rec_known | (rec_xcol_valid_q[cs*R+s] & rec_row_same[cs*R+s]);
      end
      rec_xcol_push[cs] = rec_xcol & rec_col_win[cs] & ~rec_known & ~rec_xcol_valid_q[cs*R+R-1];
      rec_set_bad[R+cs] = rec_xcol & rec_col_win[cs] & ~rec_known & rec_xcol_valid_q[cs*R+R-1];
    end
    for (rs = 0; rs < R; rs = rs + 1) begin
      for (cs = 0; cs < C; cs = cs + 1) begin
        rec_set_forbid[rs*C+cs] = rec_pair & rec_row_win[rs] & rec_col_win[cs];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_xrow_valid_q <= {(R * C) {1'b0}};
      rec_xcol_valid_q <= {(C * R) {1'b0}};
      rec_bad_q        <= {(R + C) {1'b0}};
      rec_forbid_q     <= {(R * C) {1'b0}};
      rec_s2_valid_q   <= 1'b0;
    end else if (rec_clear) begin
      rec_xrow_valid_q <= {(R * C) {1'b0}};
      rec_xcol_valid_q <= {(C * R) {1'b0}};
      rec_bad_q        <= {(R + C) {1'b0}};
      rec_forbid_q     <= {(R * C) {1'b0}};
      rec_s2_valid_q   <= 1'b0;
    end else begin
      rec_xrow_valid_q <= rec_xrow_valid_d;
      rec_xcol_valid_q <= rec_xcol_valid_d;
      rec_bad_q        <= rec_bad_q | rec_set_bad;
      rec_forbid_q     <= rec_forbid_q | rec_set_forbid;
      rec_s2_valid_q   <= rec_cell_valid;
    end
  end

  // Store the crossing lines of each spare as one shifting group
  genvar gs;

  generate
    for (gs = 0; gs < R; gs = gs + 1) begin : g_xrow
      wire [C*IO_IDX_W-1:0] xrow_q;
      wire [(C+1)*IO_IDX_W-1:0] xrow_shift = {xrow_q, s2_io};
      wire [C:0] valid_shift = {rec_xrow_valid_q[gs*C+:C], 1'b1};
      wire unused_shift = &{1'b0, xrow_shift[(C+1)*IO_IDX_W-1:C*IO_IDX_W], valid_shift[C]};

      assign rec_xrow_valid_d[gs*C+:C] = rec_xrow_push[gs] ? valid_shift[C-1:0] :
          rec_xrow_valid_q[gs*C+:C];

      wm_gated_reg #(
          .WIDTH    (C * IO_IDX_W),
          .HAS_RESET(0)
      ) u_io (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (rec_xrow_push[gs]),
          .d    (xrow_shift[C*IO_IDX_W-1:0]),
          .q    (xrow_q)
      );

      assign rec_xrow_io[gs*C*IO_IDX_W+:C*IO_IDX_W] = xrow_q;
    end

    for (gs = 0; gs < C; gs = gs + 1) begin : g_xcol
      wire [    R*RW-1:0] xcol_q;
      wire [(R+1)*RW-1:0] xcol_shift = {xcol_q, s2_row};
      wire [         R:0] valid_shift = {rec_xcol_valid_q[gs*R+:R], 1'b1};
      wire                unused_shift = &{1'b0, xcol_shift[(R+1)*RW-1:R*RW], valid_shift[R]};

      assign rec_xcol_valid_d[gs*R+:R] = rec_xcol_push[gs] ? valid_shift[R-1:0] :
          rec_xcol_valid_q[gs*R+:R];

      wm_gated_reg #(
          .WIDTH    (R * RW),
          .HAS_RESET(0)
      ) u_row (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (rec_xcol_push[gs]),
          .d    (xcol_shift[R*RW-1:0]),
          .q    (xcol_q)
      );

      assign rec_xcol_row[gs*R*RW+:R*RW] = xcol_q;
    end
  endgenerate

  // Track which crossing lines the two spares of a kind share
  // Flag a*C+b of rec_eq_io is set when slot a of spare row 1 holds the I/O of slot b of spare
  // row 0, and rec_eq_row likewise for the spare columns. A push shifts the flags with the
  // slots and takes those of the new slot from the compare of the stage-two cell, so no stored
  // line is compared with another. Flags of empty slots are undefined.
  genvar ga, gb;

  generate
    if (R > 1) begin : g_eq_io
      reg [C*C-1:0] eq_io_q;

      for (ga = 0; ga < C; ga = ga + 1) begin : g_second
        for (gb = 0; gb < C; gb = gb + 1) begin : g_first
          wire after_first;
          wire after_second;

          if (gb == 0) begin : g_first_new
            assign after_first = rec_io_same[C+ga];
          end else begin : g_first_shift
            assign after_first = eq_io_q[ga*C+gb-1];
          end

          if (ga == 0) begin : g_second_new
            assign after_second = rec_io_same[gb];
          end else begin : g_second_shift
            assign after_second = eq_io_q[(ga-1)*C+gb];
          end

          always @(posedge clk) begin
            if (rec_xrow_push[0]) eq_io_q[ga*C+gb] <= after_first;
            else if (rec_xrow_push[1]) eq_io_q[ga*C+gb] <= after_second;
          end
        end
      end

      assign rec_eq_io = eq_io_q;
    end else begin : g_no_eq_io
      assign rec_eq_io = {(C * C) {1'b0}};
    end

    if (C > 1) begin : g_eq_row
      reg [R*R-1:0] eq_row_q;

      for (ga = 0; ga < R; ga = ga + 1) begin : g_second
        for (gb = 0; gb < R; gb = gb + 1) begin : g_first
          wire after_first;
          wire after_second;

          if (gb == 0) begin : g_first_new
            assign after_first = rec_row_same[R+ga];
          end else begin : g_first_shift
            assign after_first = eq_row_q[ga*R+gb-1];
          end

          if (ga == 0) begin : g_second_new
            assign after_second = rec_row_same[gb];
          end else begin : g_second_shift
            assign after_second = eq_row_q[(ga-1)*R+gb];
          end

          always @(posedge clk) begin
            if (rec_xcol_push[0]) eq_row_q[ga*R+gb] <= after_first;
            else if (rec_xcol_push[1]) eq_row_q[ga*R+gb] <= after_second;
          end
        end
      end

      assign rec_eq_row = eq_row_q;
    end else begin : g_no_eq_row
      assign rec_eq_row = {(R * R) {1'b0}};
    end
  endgenerate

  assign rec_xrow_valid = rec_xrow_valid_q;
  assign rec_xcol_valid = rec_xcol_valid_q;
  assign rec_bad        = rec_bad_q;
  assign rec_forbid     = rec_forbid_q;

endmodule
