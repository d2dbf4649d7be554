// Bound checkers of the March controller

module wm_diag_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       run_start,
    input logic       diag_push,
    input logic       diag_pop,
    input logic       diag_full,
    input logic       diag_empty,
    input logic       diag_drop,
    input logic       diag_fill,
    input logic [2:0] diag_count_q,
    input logic [1:0] diag_wr_ptr_q,
    input logic [1:0] diag_rd_ptr_q,
    input logic       ro_busy_q,
    input logic       eng_stopped
);

  // FIFO handshake
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) diag_push |-> !diag_full || diag_pop);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) diag_pop |-> !diag_empty);

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) diag_drop |-> diag_full && !diag_pop);

  // Count and pointers agree
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) diag_count_q <= 3'd4);

  a_count_matches_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      2'(diag_wr_ptr_q - diag_rd_ptr_q) == diag_count_q[1:0]);

  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !run_start |=> diag_count_q == $past(
      diag_count_q
  ) + 3'($past(
      diag_push
  )) - 3'($past(
      diag_pop
  )));

  a_fill_is_full :
  assert property (@(posedge clk) disable iff (!rst_n) diag_fill && !run_start |=> diag_full);

  // Readout only from a stop
  a_readout_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) ro_busy_q |-> eng_stopped);

endmodule

module wm_march_engine_sva #(
    parameter int MAXS   = 1,
    parameter int IS_ROM = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        eng_start,
    input logic        eng_stop_req,
    input logic        eng_fill_stop,
    input logic        eng_halt,
    input logic        eng_run_end,
    input logic        eng_check,
    input logic        eng_done_q,
    input logic        eng_early_q,
    input logic [ 1:0] eng_op_q,
    input logic        eng_in_idle,
    input logic        eng_in_run,
    input logic        eng_in_pause,
    input logic        eng_in_stopped,
    input logic        eng_issue,
    input logic        eng_walking,
    input logic        eng_in_release,
    input logic        eng_in_check,
    input logic        eng_stop_now,
    input logic        eng_fill_now,
    input logic        fetch_req,
    input logic        fetch_valid,
    input logic [19:0] fetch_data,
    input logic        eng_fetch_final,
    input logic        eng_fetch_wait_q,
    input logic        eng_next_valid_q
);

  wire eng_access = eng_op_q == 2'd1 || eng_op_q == 2'd2;

  // One op source per cycle
  a_one_op_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {eng_issue, eng_walking, eng_in_release, eng_in_check}
  ));

  // The signature check directly follows the last read
  a_check_after_run :
  assert property (@(posedge clk) disable iff (!rst_n) eng_in_check |-> $past(eng_in_run));

  // Reads and writes only from a running element
  a_access_from_run :
  assert property (@(posedge clk) disable iff (!rst_n) eng_access |-> $past(eng_in_run));

  a_quiet_when_paused :
  assert property (@(posedge clk) disable iff (!rst_n) eng_in_pause |=> !eng_access);

  a_quiet_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) eng_in_stopped |=> !eng_access);

  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_in_idle |=> !eng_access);

  a_stop_at_next_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_stop_now || eng_fill_now |=> !eng_access);

  // One fetch in flight, none while the buffer is full
  a_fetch_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_req |-> !eng_fetch_wait_q && !eng_next_valid_q);

  // Count down the cycles in which the last access can still meet a hold before its collar.
  // An op issued in cycle t enters the farthest collar in t + MAXS, and a stop that the engine
  // sees in cycle c reaches the collars in c + 1.
  logic [2:0] spine_left_q;
  logic       stop_in_spine_q;
  wire        in_spine = eng_access || eng_check || spine_left_q != 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spine_left_q    <= 3'd0;
      stop_in_spine_q <= 1'b0;
    end else begin
      if (eng_access || eng_check) spine_left_q <= 3'(MAXS - 1);
      else if (spine_left_q != 3'd0) spine_left_q <= spine_left_q - 3'd1;

      if (eng_start) stop_in_spine_q <= 1'b0;
      else if (eng_stop_req && in_spine) stop_in_spine_q <= 1'b1;
    end
  end

  // A batch that met a stop with an access in the spine never ends as completed
  a_stop_in_spine_ends_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_done_q && stop_in_spine_q |-> eng_early_q);

  // Mark the cycle from which a ROM batch issues no more test ops, the signature check
  logic       issued_all_q;
  logic       ops_seen_q;
  logic       fill_seen_q;
  logic       stop_counts_q;
  wire        last_issue = eng_in_check && !eng_halt;

  // Count the normal elements that the batch fetched and those that it finished before its
  // first stop. Any normal element fetched beyond those still had ops to issue at the stop.
  logic [5:0] normal_fetched_q;
  logic [5:0] normal_done_q;
  logic [5:0] done_at_stop_q;
  logic       stop_seen_q;
  logic       final_fetched_q;
  wire        stop_seen = eng_stop_req && !eng_in_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_all_q     <= 1'b0;
      ops_seen_q       <= 1'b0;
      fill_seen_q      <= 1'b0;
      stop_counts_q    <= 1'b0;
      normal_fetched_q <= 6'd0;
      normal_done_q    <= 6'd0;
      done_at_stop_q   <= 6'd0;
      stop_seen_q      <= 1'b0;
      final_fetched_q  <= 1'b0;
    end else if (eng_start) begin
      issued_all_q     <= 1'b0;
      ops_seen_q       <= 1'b0;
      fill_seen_q      <= 1'b0;
      stop_counts_q    <= 1'b0;
      normal_fetched_q <= 6'd0;
      normal_done_q    <= 6'd0;
      done_at_stop_q   <= 6'd0;
      stop_seen_q      <= 1'b0;
      final_fetched_q  <= 1'b0;
    end else begin
      if (last_issue) issued_all_q <= 1'b1;
      if (eng_access || eng_check) ops_seen_q <= 1'b1;
      if (eng_fill_stop && !eng_in_idle) fill_seen_q <= 1'b1;
      if (IS_ROM != 0 && stop_seen && (!issued_all_q || in_spine)) stop_counts_q <= 1'b1;
      if (IS_ROM == 0 && stop_seen && in_spine) stop_counts_q <= 1'b1;

      if (fetch_valid && !fetch_data[19]) normal_fetched_q <= normal_fetched_q + 6'd1;
      if (fetch_valid && eng_fetch_final) final_fetched_q <= 1'b1;
      if (eng_run_end) normal_done_q <= normal_done_q + 6'd1;
      if (stop_seen && !stop_seen_q) begin
        stop_seen_q    <= 1'b1;
        done_at_stop_q <= normal_done_q;
      end
    end
  end

  wire ops_after_stop = (IS_ROM == 0) && stop_seen_q && normal_fetched_q > done_at_stop_q;

  // First cycle of the batch in which the engine sees a stop, read by the tests
  wire stop_first = stop_seen && !stop_seen_q;

  // Decide the end of a batch with test ops by the stop rule alone: early exactly when a
  // stop came before the last op left the spine. A fill ends a batch early by its own rule.
  a_end_follows_stop_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_done_q && ops_seen_q && !fill_seen_q |-> eng_early_q == (stop_counts_q || ops_after_stop));

  // A stop that leaves the batch complete must have let the engine see the program's end
  a_late_stop_saw_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_done_q && stop_seen_q && !eng_early_q && IS_ROM == 0 |-> final_fetched_q);

endmodule

module wm_prog_store_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       ps_rd,
    input logic [3:0] fetch_req,
    input logic [3:0] ps_gnt,
    input logic [3:0] ps_valid_q
);

  // Fetch grant
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ps_gnt));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (ps_gnt & ~fetch_req) == 4'h0);

  a_register_read_first :
  assert property (@(posedge clk) disable iff (!rst_n) ps_rd |-> ps_gnt == 4'h0);

  a_grant_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) !ps_rd && fetch_req != 4'h0 |-> ps_gnt != 4'h0);

  a_valid_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ps_gnt != 4'h0 |=> ps_valid_q == $past(
      ps_gnt
  ));

endmodule

module wm_ctrl_sva #(
    parameter integer SHAPE = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        batch_done,
    input logic        batch_early,
    input logic        list_stop,
    input logic [15:0] batch_fail
);

  `include "wm_shapes.vh"

  // A ROM fails only by its signature check, which an early end drops. A fill stop is
  // left out, because it can end the batch after the check was logged.
  if (SHAPE == SHAPE_R32) begin : g_rom
    a_rom_early_end_never_fails :
    assert property (@(posedge clk) disable iff (!rst_n)
        batch_done && batch_early && !list_stop |-> batch_fail == 16'h0);
  end

endmodule

bind wm_diag wm_diag_sva u_diag_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .run_start    (run_start),
    .diag_push    (diag_push),
    .diag_pop     (diag_pop),
    .diag_full    (diag_full),
    .diag_empty   (diag_empty),
    .diag_drop    (diag_drop),
    .diag_fill    (diag_fill),
    .diag_count_q (diag_count_q),
    .diag_wr_ptr_q(diag_wr_ptr_q),
    .diag_rd_ptr_q(diag_rd_ptr_q),
    .ro_busy_q    (ro_busy_q),
    .eng_stopped  (eng_stopped)
);

bind wm_march_engine wm_march_engine_sva #(
    .MAXS  (MAXS),
    .IS_ROM(IS_ROM)
) u_engine_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .eng_start       (eng_start),
    .eng_stop_req    (eng_stop_req),
    .eng_fill_stop   (eng_fill_stop),
    .eng_halt        (eng_halt),
    .eng_run_end     (eng_run_end),
    .eng_check       (eng_check),
    .eng_done_q      (eng_done_q),
    .eng_early_q     (eng_early_q),
    .eng_op_q        (eng_op_q),
    .eng_in_idle     (eng_in_idle),
    .eng_in_run      (eng_in_run),
    .eng_in_pause    (eng_in_pause),
    .eng_in_stopped  (eng_in_stopped),
    .eng_issue       (eng_issue),
    .eng_walking     (eng_walking),
    .eng_in_release  (eng_in_release),
    .eng_in_check    (eng_in_check),
    .eng_stop_now    (eng_stop_now),
    .eng_fill_now    (eng_fill_now),
    .fetch_req       (fetch_req),
    .fetch_valid     (fetch_valid),
    .fetch_data      (fetch_data),
    .eng_fetch_final (eng_fetch_final),
    .eng_fetch_wait_q(eng_fetch_wait_q),
    .eng_next_valid_q(eng_next_valid_q)
);

bind wm_prog_store wm_prog_store_sva u_store_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ps_rd     (ps_rd),
    .fetch_req (fetch_req),
    .ps_gnt    (ps_gnt),
    .ps_valid_q(ps_valid_q)
);

bind wm_ctrl wm_ctrl_sva #(
    .SHAPE(SHAPE)
) u_ctrl_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .batch_done (batch_done),
    .batch_early(batch_early),
    .list_stop  (list_stop),
    .batch_fail (batch_fail)
);
