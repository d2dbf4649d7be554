// In-field handshake checkers

// Sequencer side of the handshake
module wm_infield_seq_sva #(
    parameter int NM = 4
) (
    input logic          clk,
    input logic          rst_n,
    input logic [   2:0] state_q,
    input logic          req_q,
    input logic          launch_q,
    input logic          stop_q,
    input logic          lost_q,
    input logic          gnt_s,
    input logic          end_s,
    input logic          hold_s,
    input logic          abort_s,
    input logic          ift_loss_ack,
    input logic [  19:0] cfg_wait,
    input logic [NM-1:0] ift_req,
    input logic [NM-1:0] ift_gnt,
    input logic [NM-1:0] ift_keep_iso
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_ASK = 3'd2;
  localparam logic [2:0] ST_WAIT = 3'd3;
  localparam logic [2:0] ST_RUN = 3'd4;
  localparam logic [2:0] ST_LOST = 3'd5;
  localparam logic [2:0] ST_HANDBACK = 3'd7;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Request one memory at a time, and move between memories only through low
  a_req_onehot :
  assert property ($onehot0(ift_req));

  a_req_no_switch :
  assert property (ift_req != $past(ift_req) |-> ift_req == '0 || $past(ift_req) == '0);

  // Keep isolated only a memory whose request is still up
  a_keep_needs_req :
  assert property ((ift_keep_iso & ~ift_req) == '0);

  for (genvar m = 0; m < NM; m++) begin : g_mem
    // Raise a request only at an edge that samples its grant low
    a_rise_grant_low :
    assert property ($rose(ift_req[m]) |-> !$past(ift_gnt[m]));

    c_grant_before_request :
    cover property (ift_gnt[m] && !ift_req[m] && state_q == ST_ASK);

    c_preempt_after_one :
    cover property ($rose(ift_gnt[m]) && ift_req[m] ##1 !ift_gnt[m] && ift_req[m]);
  end

  // Withdraw an ungranted request after exactly the grant wait
  int unsigned waited;
  int unsigned wait_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= 0;
    end else if (state_q == ST_WAIT) begin
      waited <= waited + 1;
    end else begin
      waited <= 0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q != ST_WAIT) wait_cycles <= (cfg_wait == 0) ? 1 : 32'(cfg_wait);
  end

  a_wait_exact :
  assert property (state_q == ST_WAIT && !gnt_s && !hold_s && !abort_s && waited + 1 == wait_cycles
                   |=> !req_q);

  a_wait_not_early :
  assert property (state_q == ST_WAIT && !gnt_s && !hold_s && !abort_s && waited + 1 < wait_cycles
                   |=> req_q);

  // Launch only after a sampled grant
  a_launch_granted :
  assert property (launch_q |-> $past(state_q == ST_WAIT && gnt_s));

  // After the grant, drop the request only at the controller's end or the handback
  a_fall_after_grant :
  assert property ($fell(req_q) && $past(state_q == ST_RUN) |-> $past(end_s && !lost_q));

  a_fall_after_loss :
  assert property ($fell(req_q) && $past(state_q != ST_ASK && state_q != ST_WAIT && state_q != ST_RUN)
                   |-> $past(state_q == ST_HANDBACK));

  // Stop the controller at a grant sampled low, and never outside a test
  a_preempt_stops :
  assert property (state_q == ST_RUN && !end_s && !gnt_s |=> stop_q || state_q == ST_IDLE);

  a_stop_in_run :
  assert property (stop_q |-> state_q == ST_RUN || $past(state_q == ST_RUN));

  // Keep a lost memory requested until its acknowledge
  a_lost_holds_req :
  assert property (state_q == ST_LOST |-> req_q && lost_q);

  a_lost_waits_ack :
  assert property (state_q == ST_LOST && !ift_loss_ack |=> state_q == ST_LOST);

  c_lost :
  cover property (state_q == ST_LOST);

  c_not_granted :
  cover property ($fell(req_q) && $past(state_q == ST_WAIT));

endmodule

// Arbitration of in-field requests against software requests
module wm_infield_arb_sva (
    input logic clk,
    input logic rst_n,
    input logic ift_take,
    input logic ift_busy,
    input logic start_req_s,
    input logic start_refused_s,
    input logic fuse_program,
    input logic rsel_go,
    input logic any_busy_s,
    input logic fuse_busy,
    input logic rsel_busy,
    input logic repair_ready,
    input logic hold_any
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Give a controller or a repair chain one owner
  a_take_alone :
  assert property (ift_take |-> !(start_req_s && !start_refused_s) && !fuse_program && !rsel_go);

  a_take_idle :
  assert property (ift_take |-> !any_busy_s && !fuse_busy && !rsel_busy && repair_ready &&
                   !hold_any && !ift_busy);

  a_no_start_in_test :
  assert property (ift_busy |-> !(start_req_s && !start_refused_s) && !fuse_program && !rsel_go);

  c_take_refused_by_start :
  cover property (start_req_s && !start_refused_s && !ift_busy);

endmodule

bind wm_infield_seq wm_infield_seq_sva #(
    .NM(NM)
) u_infield_seq_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .state_q     (state_q),
    .req_q       (req_q),
    .launch_q    (launch_q),
    .stop_q      (stop_q),
    .lost_q      (lost_q),
    .gnt_s       (gnt_s),
    .end_s       (end_s),
    .hold_s      (hold_s),
    .abort_s     (abort_s),
    .ift_loss_ack(ift_loss_ack),
    .cfg_wait    (cfg_wait),
    .ift_req     (ift_req),
    .ift_gnt     (ift_gnt),
    .ift_keep_iso(ift_keep_iso)
);

bind wm_regmap wm_infield_arb_sva u_infield_arb_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ift_take       (ift_take),
    .ift_busy       (ift_busy),
    .start_req_s    (start_req_s),
    .start_refused_s(start_refused_s),
    .fuse_program   (fuse_program),
    .rsel_go        (rsel_go),
    .any_busy_s     (any_busy_s),
    .fuse_busy      (fuse_busy),
    .rsel_busy      (rsel_busy),
    .repair_ready   (repair_ready),
    .hold_any       (|cl_hold)
);
