// One spare order of the redundancy analysis

module wm_bira_order (
    clk,
    rst_n,
    ord_init,
    ord_step,
    ord_ent_hot,
    ord_pos_hot,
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
  localparam integer CNT_W = 2;

  // Index casts
  // verilator lint_off UNUSEDSIGNAL
  function automatic [CNT_W:0] cnt_of;
    input integer value;
    cnt_of = value[CNT_W:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  input clk;
  input rst_n;
  input ord_init;
  input ord_step;
  input [NRE-1:0] ord_ent_hot;
  input [NPOS-1:0] ord_pos_hot;
  input [CNT_W-1:0] ord_rows_left;
  input [CNT_W-1:0] ord_cols_left;
  input [NRE-1:0] ord_row_eq;
  input [NPOS-1:0] ord_slot_eq;
  output ord_cover;
  output [CNT_W-1:0] ord_rows_used;
  output [CNT_W-1:0] ord_cols_used;
  output ord_row_hit;
  output ord_io_hit;

  // Chosen lines as marks on CAM entries and slots
  // A row line is the row of its entry, and a column line the I/O of its slot, so the CAM
  // compare of any row or I/O against the entries tells whether it is a chosen line.
  reg  [  NRE-1:0] ord_row_mark_q;
  reg  [ NPOS-1:0] ord_col_mark_q;
  reg  [CNT_W-1:0] ord_rows_used_q;
  reg  [CNT_W-1:0] ord_cols_used_q;
  reg              ord_fail_q;
  reg              ord_next_col;

  wire             ord_row_hit = |(ord_row_mark_q & ord_row_eq);
  wire             ord_io_hit = |(ord_col_mark_q & ord_slot_eq);

  always @(*) begin : ord_seq
    integer i;

    ord_next_col = 1'b0;
    for (i = 0; i < R + C; i = i + 1) begin
      if ({1'b0, ord_rows_used_q} + {1'b0, ord_cols_used_q} == cnt_of(i)) ord_next_col = SEQ[i];
    end
  end

  // Give an uncovered cell the next spare of the order
  wire ord_rows_out = ord_rows_used_q == ord_rows_left;
  wire ord_cols_out = ord_cols_used_q == ord_cols_left;
  wire ord_take = ord_step & ~ord_row_hit & ~ord_io_hit & ~ord_fail_q;
  wire ord_take_row = ord_take & ~ord_rows_out & (ord_cols_out | ~ord_next_col);
  wire ord_take_col = ord_take & ~ord_cols_out & (ord_rows_out | ord_next_col);

  // Mark the lines taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_fail_q      <= 1'b0;
      ord_row_mark_q  <= {NRE{1'b0}};
      ord_col_mark_q  <= {NPOS{1'b0}};
      ord_rows_used_q <= {CNT_W{1'b0}};
      ord_cols_used_q <= {CNT_W{1'b0}};
    end else if (ord_init) begin
      ord_fail_q      <= 1'b0;
      ord_row_mark_q  <= {NRE{1'b0}};
      ord_col_mark_q  <= {NPOS{1'b0}};
      ord_rows_used_q <= {CNT_W{1'b0}};
      ord_cols_used_q <= {CNT_W{1'b0}};
    end else begin
      if (ord_take & ord_rows_out & ord_cols_out) ord_fail_q <= 1'b1;
      if (ord_take_row) begin
        ord_row_mark_q  <= ord_row_mark_q | ord_ent_hot;
        ord_rows_used_q <= ord_rows_used_q + 1'b1;
      end
      if (ord_take_col) begin
        ord_col_mark_q  <= ord_col_mark_q | ord_pos_hot;
        ord_cols_used_q <= ord_cols_used_q + 1'b1;
      end
    end
  end

  assign ord_cover     = ~ord_fail_q;
  assign ord_rows_used = ord_rows_used_q;
  assign ord_cols_used = ord_cols_used_q;

endmodule
