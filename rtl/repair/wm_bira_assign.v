// Spare assignment check of one analysis order

module wm_bira_assign (
    asg_step,
    asg_cover,
    asg_rows_used,
    asg_cols_used,
    asg_must_rows,
    asg_must_cols,
    asg_avail,
    asg_used,
    asg_sup,
    asg_forbid,
    asg_xunc_row,
    asg_xunc_col,
    asg_eq_io,
    asg_eq_row,
    asg_found,
    asg_new,
    asg_serve_io,
    asg_serve_row
);

  parameter integer SHAPE = 0;

  `include "wm_shapes.vh"
  `include "wm_repair.vh"

  localparam integer R = wm_shape_spare_rows(SHAPE);
  localparam integer C = wm_shape_spare_cols(SHAPE);
  localparam integer NS = R + C;
  localparam integer NX = R * C;
  localparam integer CNT_W = 2;
  localparam integer M_W = 3;

  input [1:0] asg_step;
  input asg_cover;
  input [CNT_W-1:0] asg_rows_used;
  input [CNT_W-1:0] asg_cols_used;
  input [CNT_W-1:0] asg_must_rows;
  input [CNT_W-1:0] asg_must_cols;
  input [NS-1:0] asg_avail;
  input [NS-1:0] asg_used;
  input [NS-1:0] asg_sup;
  input [R*C-1:0] asg_forbid;
  input [NX-1:0] asg_xunc_row;
  input [NX-1:0] asg_xunc_col;
  input [C*C-1:0] asg_eq_io;
  input [R*R-1:0] asg_eq_row;
  output asg_found;
  output [NS-1:0] asg_new;
  output [NX-1:0] asg_serve_io;
  output [NX-1:0] asg_serve_row;

  // Spare masks of one kind are two bits wide, the upper bit zero for a single spare
  function automatic [1:0] low_of;
    input [1:0] mask;
    low_of = {mask[1] & ~mask[0], mask[0]};
  endfunction

  function automatic [1:0] high_of;
    input [1:0] mask;
    high_of = {mask[1], mask[0] & ~mask[1]};
  endfunction

  function automatic [M_W-1:0] count_of;
    input [1:0] mask;
    count_of = {{(M_W - 1) {1'b0}}, mask[0]} + {{(M_W - 1) {1'b0}}, mask[1]};
  endfunction

  // Lines on spares: one line on two spares takes the lower or the higher by the choice bit,
  // and as many lines as spares take them all.
  function automatic [1:0] take_of;
    input [1:0] spares;
    input [M_W-1:0] lines;
    input choice;
    begin
      if (lines == {M_W{1'b0}}) take_of = 2'b00;
      else if (lines == count_of(spares)) take_of = spares;
      else take_of = choice ? high_of(spares) : low_of(spares);
    end
  endfunction

  function automatic two_of;
    input [1:0] spares;
    input [M_W-1:0] lines;
    two_of = (lines != {M_W{1'b0}}) & (lines < count_of(spares));
  endfunction

  // Crossing slots of one kind, spare a at slots a*per to a*per+per-1, padded to four slots.
  // Bit s1*per+s0 of the equality vector compares slot s1 of spare 1 with slot s0 of spare 0.
  function automatic [3:0] open_of;
    input [NX-1:0] xunc;
    input [1:0] spares;
    input integer per;
    integer b;
    begin
      open_of = 4'b0000;
      for (b = 0; b < NX; b = b + 1) open_of[b] = xunc[b] & spares[b/per];
    end
  endfunction

  function automatic [3:0] wide_of;
    input [NX-1:0] xunc;
    integer b;
    begin
      wide_of = 4'b0000;
      for (b = 0; b < NX; b = b + 1) wide_of[b] = xunc[b];
    end
  endfunction

  // Keep the first slot of every distinct open line
  function automatic [3:0] first_of;
    input [3:0] open;
    input [3:0] eq;
    input integer per;
    integer s0, s1;
    begin
      first_of = open;
      for (s1 = 0; s1 < per; s1 = s1 + 1) begin
        for (s0 = 0; s0 < per; s0 = s0 + 1) begin
          if (open[s0] && eq[s1*per+s0]) first_of[per+s1] = 1'b0;
        end
      end
    end
  endfunction

  function automatic [M_W-1:0] ones_of;
    input [3:0] vec;
    integer b;
    begin
      ones_of = {M_W{1'b0}};
      for (b = 0; b < 4; b = b + 1) ones_of = ones_of + {{(M_W - 1) {1'b0}}, vec[b]};
    end
  endfunction

  // A serving spare needs each of its own open slots served by the other spare's open line
  function automatic [1:0] self_ok_of;
    input [3:0] xunc;
    input [3:0] open;
    input [3:0] eq;
    input integer per;
    integer s, t;
    reg [1:0] hit;
    begin
      self_ok_of = 2'b11;
      for (s = 0; s < per; s = s + 1) begin
        hit = 2'b00;
        for (t = 0; t < per; t = t + 1) begin
          hit[0] = hit[0] | (open[per+t] & eq[t*per+s]);
          hit[1] = hit[1] | (open[t] & eq[s*per+t]);
        end
        if (xunc[s] && !hit[0]) self_ok_of[0] = 1'b0;
        if (xunc[per+s] && !hit[1]) self_ok_of[1] = 1'b0;
      end
    end
  endfunction

  // Widen both kinds to two spares
  wire [1:0] avail_row;
  wire [1:0] avail_col;
  wire [1:0] kept_row;
  wire [1:0] kept_col;

  generate
    if (R > 1) begin : g_rows
      assign avail_row = asg_avail[1:0];
      assign kept_row  = asg_used[1:0] & ~asg_sup[1:0];
    end else begin : g_row
      assign avail_row = {1'b0, asg_avail[0]};
      assign kept_row  = {1'b0, asg_used[0] & ~asg_sup[0]};
    end

    if (C > 1) begin : g_cols
      assign avail_col = asg_avail[R+:2];
      assign kept_col  = asg_used[R+:2] & ~asg_sup[R+:2];
    end else begin : g_col
      assign avail_col = {1'b0, asg_avail[R]};
      assign kept_col  = {1'b0, asg_used[R] & ~asg_sup[R]};
    end
  endgenerate

  wire [M_W-1:0] lines_row = {1'b0, asg_must_rows} + {1'b0, asg_rows_used};
  wire [M_W-1:0] lines_col = {1'b0, asg_must_cols} + {1'b0, asg_cols_used};
  wire [    3:0] xunc_row = wide_of(asg_xunc_row);
  wire [    3:0] xunc_col = wide_of(asg_xunc_col);
  reg  [    3:0] eq_io;
  reg  [    3:0] eq_row;

  always @(*) begin : asg_eq
    integer b;

    eq_io  = 4'b0000;
    eq_row = 4'b0000;
    for (b = 0; b < C * C; b = b + 1) eq_io[b] = asg_eq_io[b];
    for (b = 0; b < R * R; b = b + 1) eq_row[b] = asg_eq_row[b];
  end

  // Candidates go in order of new spares, then serving spares. Without new rows the row
  // choice picks a serving spare, so the column choice comes first.
  wire asg_swap = (lines_row == {M_W{1'b0}}) & (lines_col != {M_W{1'b0}});
  wire choice_row = asg_swap ? asg_step[0] : asg_step[1];
  wire choice_col = asg_swap ? asg_step[1] : asg_step[0];

  // New spares of the candidate and the crossing lines they leave open
  wire [1:0] new_row = take_of(avail_row, lines_row, choice_row);
  wire [1:0] new_col = take_of(avail_col, lines_col, choice_col);
  wire [3:0] open_io = open_of(asg_xunc_row, new_row, C);
  wire [3:0] open_row = open_of(asg_xunc_col, new_col, R);
  wire [3:0] first_io = first_of(open_io, eq_io, C);
  wire [3:0] first_row = first_of(open_row, eq_row, R);
  wire [M_W-1:0] need_col = ones_of(first_io);
  wire [M_W-1:0] need_row = ones_of(first_row);
  wire [1:0] self_ok_row = self_ok_of(xunc_row, open_io, eq_io, C);
  wire [1:0] self_ok_col = self_ok_of(xunc_col, open_row, eq_row, R);

  // Serving spares from those the candidate leaves free
  wire [1:0] free_row = avail_row & ~new_row;
  wire [1:0] free_col = avail_col & ~new_col;
  wire [1:0] serve_row = take_of(free_row, need_row, choice_row);
  wire [1:0] serve_col = take_of(free_col, need_col, choice_col);
  wire exists_row = ~choice_row | two_of(avail_row, lines_row) | two_of(free_row, need_row);
  wire exists_col = ~choice_col | two_of(avail_col, lines_col) | two_of(free_col, need_col);
  wire fits = (need_row <= count_of(free_row)) & (need_col <= count_of(free_col));

  // Check the spares in service after the repair
  wire [1:0] in_row = kept_row | new_row | serve_row;
  wire [1:0] in_col = kept_col | new_col | serve_col;
  wire serve_clean = ((serve_row & ~self_ok_row) == 2'b00) & ((serve_col & ~self_ok_col) == 2'b00);
  reg pair_clean;

  always @(*) begin : asg_pairs
    integer ak, aj;

    pair_clean = 1'b1;
    for (ak = 0; ak < R; ak = ak + 1) begin
      for (aj = 0; aj < C; aj = aj + 1) begin
        if (asg_forbid[ak*C+aj] && in_row[ak] && in_col[aj]) pair_clean = 1'b0;
      end
    end
  end

  wire [1:0] all_row = new_row | serve_row;
  wire [1:0] all_col = new_col | serve_col;
  wire       unused_wide = &{1'b0, all_row, all_col, first_io, first_row};

  assign asg_found     = asg_cover & exists_row & exists_col & fits & serve_clean & pair_clean;
  assign asg_new       = {all_col[C-1:0], all_row[R-1:0]};
  assign asg_serve_io  = first_io[NX-1:0];
  assign asg_serve_row = first_row[NX-1:0];

endmodule
