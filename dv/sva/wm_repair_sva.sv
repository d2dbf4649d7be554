// Bound checkers of the repair analysis

module wm_repair_sva #(
    parameter int SHAPE = 0
) (
    clk,
    rst_n,
    an_clear,
    an_cell_valid,
    an_spare_pass,
    an_overflow,
    an_empty,
    an_bira_start,
    an_bira_busy,
    an_bira_done,
    an_bira_ok,
    cam_slot_valid,
    cam_slot_io,
    cam_ent_must,
    cam_ent_row,
    cam_col_valid,
    cam_col_io,
    seg_used,
    rec_bad,
    bira_new,
    bira_super
);

  `include "wm_shapes.vh"
  `include "wm_repair.vh"

  localparam int R = wm_shape_spare_rows(SHAPE);
  localparam int C = wm_shape_spare_cols(SHAPE);
  localparam int RW = wm_shape_row_w(SHAPE);
  localparam int NS = R + C;
  localparam int NRE = R + R * C;
  localparam int NPOS = NRE * C;
  localparam int DONE_LIMIT = 128;

  input logic clk;
  input logic rst_n;
  input logic an_clear;
  input logic an_cell_valid;
  input logic an_spare_pass;
  input logic an_overflow;
  input logic an_empty;
  input logic an_bira_start;
  input logic an_bira_busy;
  input logic an_bira_done;
  input logic an_bira_ok;
  input logic [NPOS-1:0] cam_slot_valid;
  input logic [NPOS*IO_IDX_W-1:0] cam_slot_io;
  input logic [NRE-1:0] cam_ent_must;
  input logic [NRE*RW-1:0] cam_ent_row;
  input logic [C-1:0] cam_col_valid;
  input logic [C*IO_IDX_W-1:0] cam_col_io;
  input logic [NS-1:0] seg_used;
  input logic [NS-1:0] rec_bad;
  input logic [NS-1:0] bira_new;
  input logic [NS-1:0] bira_super;

  // Derive entry views
  logic [NRE-1:0] ent_valid;
  logic dup_row, dup_io, must_with_io, col_in_row, dup_col, io_over_rows;
  int holders;

  always_comb begin
    dup_row      = 1'b0;
    dup_io       = 1'b0;
    must_with_io = 1'b0;
    col_in_row   = 1'b0;
    dup_col      = 1'b0;
    io_over_rows = 1'b0;
    for (int e = 0; e < NRE; e++) begin
      ent_valid[e] = cam_ent_must[e] | (|cam_slot_valid[e*C+:C]);
      if (cam_ent_must[e] && |cam_slot_valid[e*C+:C]) must_with_io = 1'b1;
    end
    for (int a = 0; a < NRE; a++) begin
      for (int b = a + 1; b < NRE; b++) begin
        if (ent_valid[a] && ent_valid[b] && cam_ent_row[a*RW+:RW] == cam_ent_row[b*RW+:RW]) begin
          dup_row = 1'b1;
        end
      end
    end
    for (int p = 0; p < NPOS; p++) begin
      holders = 0;
      for (int q = 0; q < NPOS; q++) begin
        if (cam_slot_valid[p] && cam_slot_valid[q] &&
            cam_slot_io[p*IO_IDX_W+:IO_IDX_W] == cam_slot_io[q*IO_IDX_W+:IO_IDX_W]) begin
          holders++;
          if (q != p && q / C == p / C) dup_io = 1'b1;
        end
      end
      if (holders > R) io_over_rows = 1'b1;
      for (int j = 0; j < C; j++) begin
        if (cam_slot_valid[p] && cam_col_valid[j] &&
            cam_slot_io[p*IO_IDX_W+:IO_IDX_W] == cam_col_io[j*IO_IDX_W+:IO_IDX_W]) begin
          col_in_row = 1'b1;
        end
      end
    end
    for (int a = 0; a < C; a++) begin
      for (int b = a + 1; b < C; b++) begin
        if (cam_col_valid[a] && cam_col_valid[b] &&
            cam_col_io[a*IO_IDX_W+:IO_IDX_W] == cam_col_io[b*IO_IDX_W+:IO_IDX_W]) begin
          dup_col = 1'b1;
        end
      end
    end
  end

  // Track the analysis from start to done
  logic started_q;
  int   since_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      since_start_q <= 0;
    end else if (an_clear || an_bira_done) begin
      started_q     <= 1'b0;
      since_start_q <= 0;
    end else if (an_bira_start) begin
      started_q     <= 1'b1;
      since_start_q <= 1;
    end else if (started_q) begin
      since_start_q <= since_start_q + 1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CAM contents
  a_overflow_sticky :
  assert property (an_overflow && !an_clear |=> an_overflow);

  a_overflow_cleared :
  assert property (an_clear |=> !an_overflow);

  a_rows_unique :
  assert property (!dup_row);

  a_must_row_no_io :
  assert property (!must_with_io);

  a_io_once_per_row :
  assert property (!dup_io);

  a_io_within_rows :
  assert property (!io_over_rows);

  a_must_col_not_in_rows :
  assert property (!col_in_row);

  a_cols_unique :
  assert property (!dup_col);

  a_must_rows_fit :
  assert property ($countones(cam_ent_must) <= R);

  a_cols_from_lowest :
  assert property (C < 2 || !cam_col_valid[1] || cam_col_valid[0]);

  a_empty_matches :
  assert property (an_empty == (ent_valid == '0 && cam_col_valid == '0));

  // Analysis handshake
  a_start_not_busy :
  assert property (an_bira_start |-> !an_bira_busy && !started_q && !an_overflow);

  a_busy_after_start :
  assert property (an_bira_start && !an_clear |=> an_bira_busy || an_bira_done);

  a_done_after_start :
  assert property (an_bira_done |-> started_q);

  a_done_pulse :
  assert property (an_bira_done |=> !an_bira_done);

  a_done_in_time :
  assert property (started_q |-> since_start_q <= DONE_LIMIT);

  a_busy_only_started :
  assert property (an_bira_busy |-> started_q);

  // Result
  a_new_on_available :
  assert property ((bira_new & (seg_used | rec_bad)) == '0);

  a_super_of_used :
  assert property ((bira_super & ~seg_used) == '0);

  a_result_needs_ok :
  assert property (!an_bira_ok |-> bira_new == '0 && bira_super == '0);

  a_rows_in_service :
  assert property ($countones(bira_new[R-1:0] | (seg_used[R-1:0] & ~bira_super[R-1:0])) <= R);

  a_cols_in_service :
  assert property ($countones(bira_new[R+:C] | (seg_used[R+:C] & ~bira_super[R+:C])) <= C);

  a_super_with_new :
  assert property ($countones(
      bira_super[R-1:0]
  ) <= $countones(
      bira_new[R-1:0]
  ) && $countones(
      bira_super[R+:C]
  ) <= $countones(
      bira_new[R+:C]
  ));

  // Cells
  a_no_cells_while_analysing :
  assert property (an_bira_busy |-> !an_cell_valid);

  a_pass_steady_with_cells :
  assert property (an_cell_valid |-> $stable(an_spare_pass));

endmodule

bind wm_repair_an wm_repair_sva #(
    .SHAPE(SHAPE)
) u_repair_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .an_clear      (an_clear),
    .an_cell_valid (an_cell_valid),
    .an_spare_pass (an_spare_pass),
    .an_overflow   (an_overflow),
    .an_empty      (an_empty),
    .an_bira_start (an_bira_start),
    .an_bira_busy  (an_bira_busy),
    .an_bira_done  (an_bira_done),
    .an_bira_ok    (an_bira_ok),
    .cam_slot_valid(cam_slot_valid),
    .cam_slot_io   (cam_slot_io),
    .cam_ent_must  (cam_ent_must),
    .cam_ent_row   (cam_ent_row),
    .cam_col_valid (cam_col_valid),
    .cam_col_io    (cam_col_io),
    .seg_used      (seg_used),
    .rec_bad       (rec_bad),
    .bira_new      (bira_new),
    .bira_super    (bira_super)
);
