// In-field system model

`timescale 1ps / 1ps

module wm_ift_system #(
    parameter integer NM = 4
) (
    input clk,
    input rst_n,
    input func_rst_n,
    input [NM-1:0] ift_req,
    output reg [NM-1:0] ift_gnt,
    input [NM-1:0] test_active,
    input [NM-1:0] func_request,
    input [NM-1:0] test_op
);

  localparam integer NEVER = -1;
  localparam integer MAX_OPS = 14 << 11;

  // Grant behaviour, per memory
  integer grant_delay[0:NM-1];
  integer preempt_cycles[0:NM-1];
  integer preempt_op[0:NM-1];
  longint preempt_at[0:NM-1];
  bit manual[0:NM-1];
  bit manual_value[0:NM-1];

  // Holds that may let a request fall while the memory is isolated
  reg [NM-1:0] hold_expected;

  // Edges of the last handshake, numbered by posedge of clk
  longint now;
  longint rise_edge[0:NM-1];
  longint grant_edge[0:NM-1];
  longint preempt_edge[0:NM-1];
  longint fall_edge[0:NM-1];
  longint first_op_edge[0:NM-1];
  longint last_op_edge[0:NM-1];
  longint active_rise_edge[0:NM-1];
  longint active_fall_edge[0:NM-1];
  integer ops[0:NM-1];
  integer ops_at_preempt[0:NM-1];
  integer requests[0:NM-1];
  integer falls[0:NM-1];
  bit granted[0:NM-1];
  bit preempted[0:NM-1];
  bit requesting[0:NM-1];
  bit active_seen[0:NM-1];
  reg [NM-1:0] req_seen;

  // Edge of every test op of one memory at its port
  integer track;
  longint op_edge[0:MAX_OPS-1];
  reg [NM-1:0] active_sampled;

  initial begin : init
    integer m;
    now = 0;
    ift_gnt = '0;
    hold_expected = '0;
    req_seen = '0;
    active_sampled = '0;
    track = -1;
    for (m = 0; m < NM; m = m + 1) begin
      grant_delay[m] = 1;
      preempt_cycles[m] = 0;
      preempt_op[m] = 0;
      preempt_at[m] = -1;
      manual[m] = 1'b0;
      manual_value[m] = 1'b0;
      requests[m] = 0;
      falls[m] = 0;
      arm(m);
    end
  end

  // Clear the records of memory m before a test
  task automatic arm(input integer m);
    rise_edge[m] = -1;
    grant_edge[m] = -1;
    preempt_edge[m] = -1;
    fall_edge[m] = -1;
    first_op_edge[m] = -1;
    last_op_edge[m] = -1;
    active_rise_edge[m] = -1;
    active_fall_edge[m] = -1;
    ops[m] = 0;
    ops_at_preempt[m] = -1;
    granted[m] = 1'b0;
    preempted[m] = 1'b0;
    active_seen[m] = 1'b0;
  endtask

  // Clear the records of every memory without a request, before a kick or a tick
  task automatic clear_idle();
    integer m;
    for (m = 0; m < NM; m = m + 1) if (ift_req[m] !== 1'b1) arm(m);
  endtask

  // Grant a request delay edges after its rise, NEVER for no grant
  task automatic set_grant(input integer m, input integer delay);
    grant_delay[m] = delay;
    preempt_cycles[m] = 0;
    preempt_op[m] = 0;
    preempt_at[m] = -1;
    manual[m] = 1'b0;
  endtask

  // Drop the grant so that it is sampled low cycles edges after the grant edge
  task automatic set_preempt_cycles(input integer m, input integer cycles);
    preempt_cycles[m] = cycles;
    preempt_op[m] = 0;
  endtask

  // Drop the grant after the memory's port has shown count test ops
  task automatic set_preempt_op(input integer m, input integer count);
    preempt_op[m] = count;
    preempt_cycles[m] = 0;
  endtask

  // Drop the grant so that it is sampled low at edge
  task automatic set_preempt_edge(input integer m, input longint at_edge);
    preempt_at[m] = at_edge;
  endtask

  // Drive the grant by hand, whatever the request does
  task automatic force_grant(input integer m, input bit value);
    manual[m] = 1'b1;
    manual_value[m] = value;
  endtask

  task automatic release_grant(input integer m);
    manual[m] = 1'b0;
  endtask

  function automatic longint latency(input integer m);
    latency = (preempt_edge[m] >= 0 && fall_edge[m] >= 0) ? fall_edge[m] - preempt_edge[m] : -1;
  endfunction

  // The handshake exists only out of reset. Random reset values can show a
  // request before the first clk edge, so nothing is counted in reset.
  wire in_reset = rst_n !== 1'b1 || func_rst_n !== 1'b1;

  // Sample the handshake at every edge
  always @(posedge clk) begin : sample
    integer m;
    now = now + 1;
    for (m = 0; m < NM; m = m + 1) begin
      if (in_reset) begin
        requesting[m] = 1'b0;
        continue;
      end
      if (ift_req[m] && !req_seen[m]) begin
        requests[m] = requests[m] + 1;
        requesting[m] = 1'b1;
      end
      if (!ift_req[m] && req_seen[m]) begin
        fall_edge[m] = now - 1;
        falls[m] = falls[m] + 1;
        requesting[m] = 1'b0;
      end
      if (ift_req[m] && ift_gnt[m] && !granted[m]) begin
        granted[m] = 1'b1;
        grant_edge[m] = now;
      end
      if (ift_req[m] && !ift_gnt[m] && granted[m] && !preempted[m]) begin
        preempted[m] = 1'b1;
        preempt_edge[m] = now;
        ops_at_preempt[m] = ops[m];
      end
      if (test_op[m] && granted[m] && ift_req[m]) begin
        if (m == track && ops[m] < MAX_OPS) op_edge[ops[m]] = now;
        ops[m] = ops[m] + 1;
        if (first_op_edge[m] < 0) first_op_edge[m] = now;
        last_op_edge[m] = now;
      end
      if (test_active[m] && !active_sampled[m] && !active_seen[m] && ift_req[m]) begin
        active_seen[m] = 1'b1;
        active_rise_edge[m] = now - 1;
      end
      if (!test_active[m] && active_sampled[m] && active_seen[m] && active_fall_edge[m] < 0)
        active_fall_edge[m] = now - 1;
    end
    req_seen = in_reset ? '0 : ift_req;
    active_sampled = test_active;
  end

  // Drive the grant between edges. The request seen here is the value the next edge samples.
  reg [NM-1:0] req_before;
  initial req_before = '0;

  always @(negedge clk) begin : drive
    integer m;
    for (m = 0; m < NM; m = m + 1) begin
      if (in_reset) begin
        if (manual[m]) ift_gnt[m] <= manual_value[m];
        else ift_gnt[m] <= 1'b0;
        continue;
      end
      if (ift_req[m] && !req_before[m]) begin
        arm(m);
        rise_edge[m] = now;
      end
      if (manual[m]) ift_gnt[m] <= manual_value[m];
      else if (!ift_req[m]) ift_gnt[m] <= 1'b0;
      else if (!granted[m] && !ift_gnt[m]) begin
        if (grant_delay[m] != NEVER && rise_edge[m] >= 0 && now - rise_edge[m] + 1 >= grant_delay[m])
          ift_gnt[m] <= 1'b1;
      end else if (granted[m] && !preempted[m]) begin
        if (preempt_cycles[m] > 0 && now >= grant_edge[m] + preempt_cycles[m] - 1) ift_gnt[m] <= 1'b0;
        if (preempt_op[m] > 0 && ops[m] >= preempt_op[m]) ift_gnt[m] <= 1'b0;
      end
      if (preempt_at[m] >= 0 && now >= preempt_at[m] - 1 && ift_req[m]) ift_gnt[m] <= 1'b0;
    end
    req_before = in_reset ? '0 : ift_req;
  end

`ifdef WM_COVERAGE
  // Outcome by shape, as 4 * outcome + shape. A ROM test never ends LOST.
  covergroup cg_outcome with function sample (int point);
    cp_outcome_shape: coverpoint point {
      bins pass[] = {[4 : 7]};
      bins fail[] = {[8 : 11]};
      bins not_granted[] = {[12 : 15]};
      bins preempted[] = {[16 : 19]};
      bins aborted[] = {[20 : 23]};
      bins lost[] = {[24 : 26]};
      bins not_run[] = {[28 : 31]};
    }
  endgroup

  // Stop by phase, as 8 * cause + phase. Causes: preemption, abort, WS_SAFE, WS_CLAMP,
  // WS_INTEST, rst_n. Phases: before the grant, prediction pass, test pass, last
  // element, ROM. A preemption or a hold has no phase before the grant, and WS_INTEST
  // exists on S72 clusters alone.
  covergroup cg_stop with function sample (int point);
    cp_cause_phase: coverpoint point {
      bins preemption[] = {[1 : 4]};
      bins abort[] = {[8 : 12]};
      bins safe[] = {[17 : 20]};
      bins clamp[] = {[25 : 28]};
      bins intest[] = {[33 : 35]};
      bins reset[] = {[40 : 44]};
    }
  endgroup

  cg_outcome outcome_cover = new();
  cg_stop stop_cover = new();
`endif

  task automatic cover_outcome(input integer outcome, input integer shape);
`ifdef WM_COVERAGE
    outcome_cover.sample(4 * outcome + shape);
`endif
  endtask

  task automatic cover_stop(input integer cause, input integer phase);
`ifdef WM_COVERAGE
    stop_cover.sample(8 * cause + phase);
`endif
  endtask

endmodule

// Handshake checker, bound into the system model
module wm_ift_checker #(
    parameter integer NM = 4
) (
    input clk,
    input rst_n,
    input [NM-1:0] ift_req,
    input [NM-1:0] ift_gnt,
    input [NM-1:0] test_active,
    input [NM-1:0] func_request,
    input [NM-1:0] hold_expected
);

  integer errors;
  integer window_requests;
  bit window_expected;

  initial begin
    errors = 0;
    window_requests = 0;
    window_expected = 1'b0;
  end

  task automatic report(input string msg);
    errors = errors + 1;
    $display("[%0t] ERROR: in-field checker: %s", $time, msg);
  endtask

  // A functional request in the lending window is counted; a test that provokes one on purpose expects it
  task automatic window_request(input integer m);
    window_requests = window_requests + 1;
    if (window_expected) $display("[%0t] in-field checker: functional request to memory %0d in its window", $time, m);
    else report($sformatf("functional request to memory %0d between the rise of its grant and the fall of its request", m));
  endtask

  // Lent from the first edge with request and grant high to the fall of the request
  reg [NM-1:0] lent;
  wire [NM-1:0] lent_now = ift_req & (ift_gnt | lent);

  always @(posedge clk or negedge rst_n)
    if (!rst_n) lent <= '0;
    else lent <= lent_now;

  genvar m;
  generate
    for (m = 0; m < NM; m = m + 1) begin : g_mem
      request_rises_on_low_grant :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(ift_req[m]) |-> !$past(ift_gnt[m]))
      else report($sformatf("ift_req[%0d] rose at an edge that sampled its grant high", m));

      idle_while_lent :
      assert property (@(posedge clk) disable iff (!rst_n) !(lent_now[m] && func_request[m]))
      else window_request(m);

      isolated_after_grant :
      assert property (@(posedge clk) disable iff (!rst_n)
          $rose(test_active[m]) && $past(ift_req[m]) && !hold_expected[m] |-> $past(lent_now[m]))
      else report($sformatf("test_active[%0d] rose while its request was high and not yet granted", m));

      released_before_fall :
      assert property (@(posedge clk) disable iff (!rst_n)
          $fell(ift_req[m]) && !hold_expected[m] |-> !$past(test_active[m]))
      else report($sformatf("ift_req[%0d] fell while test_active was still high", m));
    end
  endgenerate

endmodule

bind wm_ift_system wm_ift_checker #(
    .NM(NM)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ift_req(ift_req),
    .ift_gnt(ift_gnt),
    .test_active(test_active),
    .func_request(func_request),
    .hold_expected(hold_expected)
);
