// Core register path checkers

// Register arbiter
module wm_regmap_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] rq_valid,
    input logic [4:0] rq_grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Grant one requester, and only a valid one
  a_grant_onehot :
  assert property ($onehot0(rq_grant));

  a_grant_valid :
  assert property ((rq_grant & ~rq_valid) == 5'd0);

  a_grant_work :
  assert property ((|rq_valid) |-> (|rq_grant));

  // Serve every waiting requester within the four others
  for (genvar i = 0; i < 5; i++) begin : g_req
    a_eventually_granted :
    assert property (rq_valid[i] |-> ##[0:7] (rq_grant[i] || !rq_valid[i]));

    c_granted :
    cover property (rq_grant[i]);
  end

  c_contention :
  cover property ($countones(rq_valid) >= 2);

endmodule

// Register crossing, clk side
module wm_reg_xing_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        xing_req_s2,
    input logic        ack,
    input logic        rq_valid,
    input logic        rq_grant,
    input logic [31:0] rdata,
    input logic        err
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Acknowledge only a performed access
  a_ack_after_grant :
  assert property ($rose(ack) |-> $past(rq_grant));

  a_grant_acks :
  assert property (rq_grant |=> ack);

  // Request the arbiter only while the request is up and not yet served
  a_valid_needs_req :
  assert property (rq_valid |-> xing_req_s2);

  a_no_valid_while_ack :
  assert property (ack |-> !rq_valid);

  // Drop acknowledge only once the request is seen low
  a_ack_drop :
  assert property ($fell(ack) |-> !$past(xing_req_s2));

  a_ack_hold :
  assert property (ack && xing_req_s2 |=> ack);

  // Keep the response stable while acknowledged
  a_rdata_stable :
  assert property (ack && $past(ack) |-> $stable(rdata) && $stable(err));

  c_handshake :
  cover property (rq_grant ##1 ack ##[1:$] !ack);

endmodule

// APB slave port
module wm_apb_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        rq_valid,
    input logic        rq_write,
    input logic [ 9:0] rq_addr,
    input logic [31:0] rq_wdata
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Answer only in the access phase
  a_ready_in_access :
  assert property (pready |-> psel && penable);

  a_err_with_ready :
  assert property (pslverr |-> pready);

  a_request_in_access :
  assert property (rq_valid |-> psel && penable && !pready);

  // Request the transfer on the bus, from the captured copy
  a_request_matches_bus :
  assert property (rq_valid |-> rq_addr == paddr[11:2] && rq_write == pwrite &&
                   (!pwrite || rq_wdata == pwdata));

  // Hold ready low in reset. The first edge in reset is not checked, because a reset that is
  // already low at time zero gives the simulator no edge to clear the flops with.
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !pready);

  // Insert exactly one wait state
  a_first_cycle_waits :
  assert property (psel && penable && !$past(psel && penable) |-> !pready);

  a_second_cycle_ready :
  assert property (psel && penable && !pready |=> pready);

  c_error :
  cover property (pready && pslverr);

endmodule

// Scheduler budget
module wm_sched_sva #(
    parameter integer NC = 4
) (
    input logic          clk,
    input logic          rst_n,
    input logic [   9:0] used_q,
    input logic [   9:0] cfg_budget,
    input logic [   3:0] admit_all_s,
    input logic [   3:0] release_all_s,
    input logic [NC-1:0] sched_busy,
    input logic [NC-1:0] ctrl_batch_start,
    input logic [NC-1:0] ctrl_busy,
    input logic          run_start,
    input logic [NC-1:0] ctrl_batch_done,
    input logic [NC-1:0] ctrl_list_stop,
    input logic          sched_aborted
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Keep admitted weight within the budget
  a_within_budget :
  assert property (used_q <= cfg_budget);

  // Return every weight once the run is over
  a_idle_empty :
  assert property (!(|sched_busy) |-> used_q == 10'd0);

  // Admit at most one memory per cycle for the block
  a_one_admission :
  assert property ($onehot0(admit_all_s));

  a_admit_or_release :
  assert property (!((|admit_all_s) && (|release_all_s)));

  // Start batches only on idle controllers
  a_start_idle :
  assert property ((ctrl_batch_start & ctrl_busy) == '0);

  c_admit :
  cover property (|admit_all_s);

  // Report a stop-on-fail list end as an abort
  a_list_stop_aborts :
  assert property ((|(ctrl_batch_done & ctrl_list_stop & sched_busy)) && !run_start |=>
                   sched_aborted);

endmodule

bind wm_regmap wm_regmap_sva u_regmap_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .rq_valid(rq_valid),
    .rq_grant(rq_grant)
);

bind wm_reg_xing wm_reg_xing_sva u_reg_xing_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .xing_req_s2(xing_req_s2),
    .ack        (ack),
    .rq_valid   (rq_valid),
    .rq_grant   (rq_grant),
    .rdata      (rdata),
    .err        (err)
);

bind wm_apb wm_apb_sva u_apb_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .paddr   (paddr),
    .psel    (psel),
    .penable (penable),
    .pwrite  (pwrite),
    .pwdata  (pwdata),
    .pready  (pready),
    .pslverr (pslverr),
    .rq_valid(rq_valid),
    .rq_write(rq_write),
    .rq_addr (rq_addr),
    .rq_wdata(rq_wdata)
);

bind wm_sched wm_sched_sva #(
    .NC(NC)
) u_sched_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .used_q          (used_q),
    .cfg_budget      (cfg_budget),
    .admit_all_s     (admit_all_s),
    .release_all_s   (release_all_s),
    .sched_busy      (sched_busy),
    .ctrl_batch_start(ctrl_batch_start),
    .ctrl_busy       (ctrl_busy),
    .run_start       (run_start),
    .ctrl_batch_done (ctrl_batch_done),
    .ctrl_list_stop  (ctrl_list_stop),
    .sched_aborted   (sched_aborted)
);
