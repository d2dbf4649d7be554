// Spare assignment check of one analysis order

module wm_bira_assign (
    asg_cover,
    asg_rows_used,
    asg_cols_used,
    asg_must_rows,
    asg_must_cols,
    asg_avail,
    asg_used,
    asg_xok,
    asg_sup,
    asg_forbid,
    asg_found,
    asg_new,
    asg_super
);

  parameter integer SHAPE = 0;

  `include "wm_shapes.vh"
  `include "wm_repair.vh"

  localparam integer R = wm_shape_spare_rows(SHAPE);
  localparam integer C = wm_shape_spare_cols(SHAPE);
  localparam integer NS = R + C;
  localparam integer CNT_W = 2;

  input asg_cover;
  input [CNT_W-1:0] asg_rows_used;
  input [CNT_W-1:0] asg_cols_used;
  input [CNT_W-1:0] asg_must_rows;
  input [CNT_W-1:0] asg_must_cols;
  input [NS-1:0] asg_avail;
  input [NS-1:0] asg_used;
  input [NS-1:0] asg_xok;
  input [NS-1:0] asg_sup;
  input [R*C-1:0] asg_forbid;
  output asg_found;
  output [NS-1:0] asg_new;
  output [NS-1:0] asg_super;

  function automatic [CNT_W-1:0] ones_of;
    input [NS-1:0] vec;
    integer b;
    begin
      ones_of = {CNT_W{1'b0}};
      for (b = 0; b < NS; b = b + 1) ones_of = ones_of + {{(CNT_W - 1) {1'b0}}, vec[b]};
    end
  endfunction

  wire [    R-1:0] acc_avail_row = asg_avail[R-1:0];
  wire [    C-1:0] acc_avail_col = asg_avail[R+:C];
  wire [    R-1:0] acc_xok_row = asg_xok[R-1:0];
  wire [    C-1:0] acc_xok_col = asg_xok[R+:C];
  wire [CNT_W-1:0] acc_avail_rows = ones_of({{C{1'b0}}, acc_avail_row});
  wire [CNT_W-1:0] acc_avail_cols = ones_of({{R{1'b0}}, acc_avail_col});

  // List the spare choices
  // One line on two available spares tries the lower spare first, and as many lines as
  // spares leave a single choice of spares, so at most two choices exist per kind.
  reg  [    R-1:0] acc_row_lo;
  reg  [    R-1:0] acc_row_hi;
  reg  [    C-1:0] acc_col_lo;
  reg  [    C-1:0] acc_col_hi;
  reg  [    R-1:0] acc_row_opt0;
  reg  [    R-1:0] acc_row_opt1;
  reg  [    C-1:0] acc_col_opt0;
  reg  [    C-1:0] acc_col_opt1;
  reg              acc_row_two;
  reg              acc_col_two;
  reg              acc_seen;
  wire [CNT_W-1:0] acc_row_lines = asg_must_rows + asg_rows_used;
  wire [CNT_W-1:0] acc_col_lines = asg_must_cols + asg_cols_used;

  function automatic accept;
    input [R-1:0] rows;
    input [C-1:0] cols;
    input [R-1:0] xok_row;
    input [C-1:0] xok_col;
    input [R-1:0] in_row;
    input [C-1:0] in_col;
    input [R*C-1:0] forbid;
    integer ak, aj;
    begin
      accept = ((rows & ~xok_row) == {R{1'b0}}) & ((cols & ~xok_col) == {C{1'b0}});
      for (ak = 0; ak < R; ak = ak + 1) begin
        for (aj = 0; aj < C; aj = aj + 1) begin
          if (forbid[ak*C+aj] && in_row[ak] && in_col[aj]) accept = 1'b0;
        end
      end
    end
  endfunction

  always @(*) begin : acc_spares
    integer rs, cs;

    acc_row_lo = {R{1'b0}};
    acc_row_hi = {R{1'b0}};
    acc_col_lo = {C{1'b0}};
    acc_col_hi = {C{1'b0}};
    acc_seen   = 1'b0;
    for (rs = 0; rs < R; rs = rs + 1) begin
      acc_row_lo[rs] = acc_avail_row[rs] & ~acc_seen;
      acc_seen       = acc_seen | acc_avail_row[rs];
    end
    acc_seen = 1'b0;
    for (rs = R - 1; rs >= 0; rs = rs - 1) begin
      acc_row_hi[rs] = acc_avail_row[rs] & ~acc_seen;
      acc_seen       = acc_seen | acc_avail_row[rs];
    end
    acc_seen = 1'b0;
    for (cs = 0; cs < C; cs = cs + 1) begin
      acc_col_lo[cs] = acc_avail_col[cs] & ~acc_seen;
      acc_seen       = acc_seen | acc_avail_col[cs];
    end
    acc_seen = 1'b0;
    for (cs = C - 1; cs >= 0; cs = cs - 1) begin
      acc_col_hi[cs] = acc_avail_col[cs] & ~acc_seen;
      acc_seen       = acc_seen | acc_avail_col[cs];
    end
    acc_row_two  = (acc_row_lines != 0) & (acc_row_lines != acc_avail_rows);
    acc_col_two  = (acc_col_lines != 0) & (acc_col_lines != acc_avail_cols);
    acc_row_opt0 = (acc_row_lines == 0) ? {R{1'b0}} : acc_row_two ? acc_row_lo : acc_avail_row;
    acc_row_opt1 = acc_row_hi;
    acc_col_opt0 = (acc_col_lines == 0) ? {C{1'b0}} : acc_col_two ? acc_col_lo : acc_avail_col;
    acc_col_opt1 = acc_col_hi;
  end

  wire [R-1:0] acc_in_row = asg_used[R-1:0] & ~asg_sup[R-1:0];
  wire [C-1:0] acc_in_col = asg_used[R+:C] & ~asg_sup[R+:C];
  wire acc_00 = accept(
      acc_row_opt0,
      acc_col_opt0,
      acc_xok_row,
      acc_xok_col,
      acc_in_row | acc_row_opt0,
      acc_in_col | acc_col_opt0,
      asg_forbid
  );
  wire acc_01 = acc_col_two & accept(
      acc_row_opt0,
      acc_col_opt1,
      acc_xok_row,
      acc_xok_col,
      acc_in_row | acc_row_opt0,
      acc_in_col | acc_col_opt1,
      asg_forbid
  );
  wire acc_10 = acc_row_two & accept(
      acc_row_opt1,
      acc_col_opt0,
      acc_xok_row,
      acc_xok_col,
      acc_in_row | acc_row_opt1,
      acc_in_col | acc_col_opt0,
      asg_forbid
  );
  wire acc_11 = acc_row_two & acc_col_two & accept(
      acc_row_opt1,
      acc_col_opt1,
      acc_xok_row,
      acc_xok_col,
      acc_in_row | acc_row_opt1,
      acc_in_col | acc_col_opt1,
      asg_forbid
  );
  assign asg_found = asg_cover & (acc_00 | acc_01 | acc_10 | acc_11);
  wire [R-1:0] acc_rows = (acc_00 | acc_01) ? acc_row_opt0 : acc_row_opt1;
  wire [C-1:0] acc_cols = (acc_00 | (~acc_01 & acc_10)) ? acc_col_opt0 : acc_col_opt1;

  assign asg_new   = {acc_cols, acc_rows};
  assign asg_super = {acc_in_col, acc_in_row} ^ asg_used;

endmodule
