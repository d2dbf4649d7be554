// One spare order of the redundancy analysis

module wm_bira_order (
    clk,
    rst_n,
    ord_init,
    ord_step,
    ord_ent,
    ord_pos,
    ord_rows_left,
    ord_cols_left,
    ord_row_eq,
    ord_slot_eq,
    ord_cover,
    ord_rows_used,
    ord_cols_used,
    ord_row_hit,
    ord_io_hit
);

  parameter integer SHAPE = 0;
  // Bit i set when step i of the order takes a spare column
  parameter [3:0] SEQ = 4'b0000;

  `include "wm_shapes.vh"
  `include "wm_repair.vh"

  localparam integer R = wm_shape_spare_rows(SHAPE);
  localparam integer C = wm_shape_spare_cols(SHAPE);
  localparam integer NRE = R + R * C;
  localparam integer NPOS = NRE * C;
  localparam integer ENT_W = $clog2(NRE + 1);
  localparam integer POS_W = $clog2(NPOS + 1);
  localparam integer CNT_W = 2;
  localparam [ENT_W-1:0] ENT_NONE = {ENT_W{1'b1}};
  localparam [POS_W-1:0] POS_NONE = {POS_W{1'b1}};

  // Index casts
  // verilator lint_off UNUSEDSIGNAL
  function automatic [ENT_W-1:0] ent_of;
    input integer value;
    ent_of = value[ENT_W-1:0];
  endfunction

  function automatic [POS_W-1:0] pos_of;
    input integer value;
    pos_of = value[POS_W-1:0];
  endfunction

  function automatic [CNT_W-1:0] used_of;
    input integer value;
    used_of = value[CNT_W-1:0];
  endfunction

  function automatic [CNT_W:0] cnt_of;
    input integer value;
    cnt_of = value[CNT_W:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  input clk;
  input rst_n;
  input ord_init;
  input ord_step;
  input [ENT_W-1:0] ord_ent;
  input [POS_W-1:0] ord_pos;
  input [CNT_W-1:0] ord_rows_left;
  input [CNT_W-1:0] ord_cols_left;
  input [NRE-1:0] ord_row_eq;
  input [NPOS-1:0] ord_slot_eq;
  output ord_cover;
  output [CNT_W-1:0] ord_rows_used;
  output [CNT_W-1:0] ord_cols_used;
  output ord_row_hit;
  output ord_io_hit;

  // Test the cell against the chosen lines
  wire [R*ENT_W-1:0] ord_rowsel;
  wire [C*POS_W-1:0] ord_colsel;
  reg                ord_fail_q;
  reg  [  CNT_W-1:0] ord_rows_used;
  reg  [  CNT_W-1:0] ord_cols_used;
  reg                ord_row_hit;
  reg                ord_io_hit;
  reg                ord_next_col;

  always @(*) begin : ord_hits
    integer i, e;

    ord_row_hit   = 1'b0;
    ord_io_hit    = 1'b0;
    ord_rows_used = {CNT_W{1'b0}};
    ord_cols_used = {CNT_W{1'b0}};
    for (i = 0; i < R; i = i + 1) begin
      if (ord_rowsel[i*ENT_W+:ENT_W] != ENT_NONE) ord_rows_used = ord_rows_used + 1'b1;
      for (e = 0; e < NRE; e = e + 1) begin
        if (ord_rowsel[i*ENT_W+:ENT_W] == ent_of(e)) ord_row_hit = ord_row_hit | ord_row_eq[e];
      end
    end
    for (i = 0; i < C; i = i + 1) begin
      if (ord_colsel[i*POS_W+:POS_W] != POS_NONE) ord_cols_used = ord_cols_used + 1'b1;
      for (e = 0; e < NPOS; e = e + 1) begin
        if (ord_colsel[i*POS_W+:POS_W] == pos_of(e)) ord_io_hit = ord_io_hit | ord_slot_eq[e];
      end
    end
    ord_next_col = 1'b0;
    for (i = 0; i < R + C; i = i + 1) begin
      if ({1'b0, ord_rows_used} + {1'b0, ord_cols_used} == cnt_of(i)) ord_next_col = SEQ[i];
    end
  end

  // Give an uncovered cell the next spare of the order
  wire ord_rows_out = ord_rows_used == ord_rows_left;
  wire ord_cols_out = ord_cols_used == ord_cols_left;
  wire ord_take = ord_step & ~ord_row_hit & ~ord_io_hit & ~ord_fail_q;
  wire ord_take_row = ord_take & ~ord_rows_out & (ord_cols_out | ~ord_next_col);
  wire ord_take_col = ord_take & ~ord_cols_out & (ord_rows_out | ord_next_col);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_fail_q <= 1'b0;
    end else if (ord_init) begin
      ord_fail_q <= 1'b0;
    end else if (ord_take & ord_rows_out & ord_cols_out) begin
      ord_fail_q <= 1'b1;
    end
  end

  // Hold the chosen lines as CAM references
  genvar gi;

  generate
    for (gi = 0; gi < R; gi = gi + 1) begin : g_row
      wm_gated_reg #(
          .WIDTH    (ENT_W),
          .HAS_RESET(0)
      ) u_sel (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (ord_init | (ord_take_row & (ord_rows_used == used_of(gi)))),
          .d    (ord_init ? ENT_NONE : ord_ent),
          .q    (ord_rowsel[gi*ENT_W+:ENT_W])
      );
    end

    for (gi = 0; gi < C; gi = gi + 1) begin : g_col
      wm_gated_reg #(
          .WIDTH    (POS_W),
          .HAS_RESET(0)
      ) u_sel (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (ord_init | (ord_take_col & (ord_cols_used == used_of(gi)))),
          .d    (ord_init ? POS_NONE : ord_pos),
          .q    (ord_colsel[gi*POS_W+:POS_W])
      );
    end
  endgenerate

  assign ord_cover = ~ord_fail_q;

endmodule
