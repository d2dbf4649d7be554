// Power-budget scheduler

module wm_sched (
    clk,
    rst_n,
    run_start,
    run_abort,
    cl_hold,
    cfg_budget,
    cfg_run_sel,
    cfg_weight,
    ctrl_busy,
    ctrl_batch_done,
    ctrl_checked,
    ctrl_batch_fail,
    ctrl_batch_early,
    ctrl_list_stop,
    ctrl_report,
    ctrl_report_data,
    ctrl_batch_start,
    ctrl_batch_mask,
    ctrl_abort,
    sched_result,
    sched_busy,
    sched_done,
    sched_aborted,
    sched_done_evt,
    sched_fail_evt,
    sched_unrep_evt,
    sched_abort_evt
);

  parameter integer NC = 4;
  parameter integer NM = 48;
  parameter [7:0] CL_SHAPE = 8'h90;
  parameter [19:0] CL_MEMS = 20'h84108;
  parameter integer FULL = 1;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_cluster.vh"
  `include "wm_regmap.vh"
  `include "wm_repair.vh"

  input clk;
  input rst_n;

  // run control
  input run_start;
  input [NC-1:0] run_abort;
  input [NC-1:0] cl_hold;
  input [BUDGET_W-1:0] cfg_budget;
  input [NM-1:0] cfg_run_sel;
  input [NM*WEIGHT_W-1:0] cfg_weight;

  // controllers
  input [NC-1:0] ctrl_busy;
  input [NC-1:0] ctrl_batch_done;
  input [NC-1:0] ctrl_checked;
  input [NC*MAX_MEMS-1:0] ctrl_batch_fail;
  input [NC-1:0] ctrl_batch_early;
  input [NC-1:0] ctrl_list_stop;
  input [NC-1:0] ctrl_report;
  input [NC*RSTAT_W-1:0] ctrl_report_data;
  output [NC-1:0] ctrl_batch_start;
  output [NC*MAX_MEMS-1:0] ctrl_batch_mask;
  output [NC-1:0] ctrl_abort;

  // status
  output [NM*RES_W-1:0] sched_result;
  output [NC-1:0] sched_busy;
  output [NC-1:0] sched_done;
  output sched_aborted;
  output [NC-1:0] sched_done_evt;
  output sched_fail_evt;
  output sched_unrep_evt;
  output sched_abort_evt;

  localparam integer SLOT_W = 2;
  localparam integer BATCH_W = 8;
  localparam integer RES_STORE_W = 3;

  localparam [31:0] LAST_SLOT_INT = NC - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INT[SLOT_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_FORM = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_RELEASE = 2'd3;

  // Rotate admission slot
  // The first candidates are ready two cycles after a start, so the start loads the last slot
  // and controller 0 holds the first slot in which a memory can be admitted.
  reg [SLOT_W-1:0] slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= {SLOT_W{1'b0}};
    end else if (run_start) begin
      slot_q <= LAST_SLOT;
    end else if (slot_q == LAST_SLOT) begin
      slot_q <= {SLOT_W{1'b0}};
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // Compare slot candidate against budget
  reg [BUDGET_W-1:0] used_q;
  wire [4*WEIGHT_W-1:0] cand_weight_all_s;
  wire [4*BATCH_W-1:0] batch_weight_all_s;
  wire [3:0] release_all_s;
  wire [3:0] admit_all_s;
  wire [WEIGHT_W-1:0] slot_weight_s = cand_weight_all_s[slot_q*WEIGHT_W+:WEIGHT_W];
  wire [BATCH_W-1:0] slot_batch_weight_s = batch_weight_all_s[slot_q*BATCH_W+:BATCH_W];
  wire [BUDGET_W:0] slot_sum_s = {1'b0, used_q} + {{(BUDGET_W + 1 - WEIGHT_W) {1'b0}}, slot_weight_s};
  wire slot_fits_s = (slot_sum_s <= {1'b0, cfg_budget});
  wire slot_heavy_s = ({{(BUDGET_W - WEIGHT_W) {1'b0}}, slot_weight_s} > cfg_budget);

  // Add admitted weight, subtract released batches
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= {BUDGET_W{1'b0}};
    end else if (|release_all_s) begin
      used_q <= used_q - {{(BUDGET_W - BATCH_W) {1'b0}}, slot_batch_weight_s};
    end else if (|admit_all_s) begin
      used_q <= slot_sum_s[BUDGET_W-1:0];
    end
  end

  // Controllers
  wire [NC-1:0] abort_pending_s;
  wire [NC-1:0] abort_pending_d;
  wire [NC-1:0] fail_evt_s;
  wire [NC-1:0] unrep_evt_s;
  wire [NC-1:0] abort_seen_s;
  reg           aborted_q;

  genvar c;
  genvar m;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_ctrl
      if (c < NC) begin : g_built
        localparam integer FIRST = wm_cl_first(CL_MEMS, c);
        localparam integer MEMS = wm_cl_mems(CL_MEMS, c);
        localparam integer REPAIRABLE = (FULL != 0 && wm_shape_repairable(
            wm_cl_shape(CL_SHAPE, c)
        ) != 0) ? 1 : 0;

        reg [1:0] state_q;
        reg [1:0] state_d;
        reg [BATCH_W-1:0] batch_weight_q;
        reg [3:0] cand_index_q;
        reg [WEIGHT_W-1:0] cand_weight_q;
        reg cand_valid_q;
        reg abort_q;
        reg done_q;
        wire [MEMS-1:0] queued_s;
        wire [MEMS-1:0] testing_s;
        wire [MEMS-1:0] lowest_s;
        reg [3:0] lowest_index_s;
        reg [WEIGHT_W-1:0] lowest_weight_s;
        integer k;

        wire slot_here_s = (slot_q == c);
        wire busy_s = (state_q != ST_IDLE);
        wire queued_any_s = |queued_s;
        wire member_any_s = |testing_s;
        wire has_work_s = queued_any_s | member_any_s | (state_q == ST_RUN);
        wire abort_now_s = busy_s & (run_abort[c] | (cl_hold[c] & has_work_s));
        wire forming_s = (state_q == ST_FORM) & ~abort_now_s;
        wire offered_s = forming_s & slot_here_s;

        // Decide at the slot
        wire admit_s = offered_s & cand_valid_q & ~slot_heavy_s & slot_fits_s;
        wire skip_s = offered_s & cand_valid_q & slot_heavy_s;
        wire close_s = offered_s & member_any_s & ~ctrl_busy[c] &
            ((cand_valid_q & ~slot_heavy_s & ~slot_fits_s) | (~cand_valid_q & ~queued_any_s));
        wire finish_s = offered_s & ~member_any_s & ~cand_valid_q & ~queued_any_s;
        wire release_s = (state_q == ST_RELEASE) & slot_here_s;

        // End the list on abort, early batch end or fill stop
        wire batch_end_s = (state_q == ST_RUN) & ctrl_batch_done[c];
        wire abort_form_s = (state_q == ST_FORM) & abort_now_s;
        wire list_stop_s = batch_end_s & ctrl_list_stop[c];
        wire end_queue_s = abort_now_s | (batch_end_s & ctrl_batch_early[c]) | list_stop_s;

        // Report a fill stop as an abort, in STATUS.ABORTED and IRQ_STATUS.ABORT
        wire abort_any_s = abort_now_s | list_stop_s;

        // Map the repair outcome of one memory to its result
        wire checked_s = (state_q == ST_RUN) & ctrl_checked[c];
        wire [CMD_IDX_W-1:0] report_mem_s = ctrl_report_data[c*RSTAT_W+RSTAT_MEM_LSB+:CMD_IDX_W];
        wire [OUTCOME_W-1:0] outcome_s = ctrl_report_data[c*RSTAT_W+RSTAT_OUTCOME_LSB+:OUTCOME_W];
        wire report_s = (state_q == ST_RUN) & ctrl_report[c];
        wire not_reproduced_s = outcome_s == OUTCOME_NOT_REPRODUCED;
        wire status_unused_s = |{ctrl_report_data[c*RSTAT_W+RSTAT_OUTCOME_LSB+OUTCOME_W+:1],
            ctrl_report_data[c*RSTAT_W+RSTAT_NEW_LSB+:3*MAX_SPARES]};
        reg [RES_STORE_W-1:0] report_result_s;

        always @(*) begin
          case (outcome_s)
            OUTCOME_REPAIRED:       report_result_s = RES_REPAIRED[RES_STORE_W-1:0];
            OUTCOME_NOT_REPRODUCED: report_result_s = RES_FAIL[RES_STORE_W-1:0];
            OUTCOME_ABORTED:        report_result_s = RES_ABORTED[RES_STORE_W-1:0];
            default:                report_result_s = RES_UNREPAIRABLE[RES_STORE_W-1:0];
          endcase
        end
        wire change_s = run_start | admit_s | skip_s | end_queue_s;

        always @(*) begin
          state_d = state_q;
          case (state_q)
            ST_IDLE: if (run_start) state_d = ST_FORM;
            ST_FORM: begin
              if (abort_now_s) state_d = ST_RELEASE;
              else if (close_s) state_d = ST_RUN;
              else if (finish_s) state_d = ST_IDLE;
            end
            ST_RUN:  if (ctrl_batch_done[c]) state_d = ST_RELEASE;
            default: begin
              if (release_s) state_d = (queued_any_s & ~abort_q & ~abort_now_s) ? ST_FORM : ST_IDLE;
            end
          endcase
        end

        // Clear the batch weight while idle and at each release
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            batch_weight_q <= {BATCH_W{1'b0}};
          end else if (release_s || !busy_s) begin
            batch_weight_q <= {BATCH_W{1'b0}};
          end else if (admit_s) begin
            batch_weight_q <= batch_weight_q + {{(BATCH_W - WEIGHT_W) {1'b0}}, cand_weight_q};
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            state_q <= ST_IDLE;
            abort_q <= 1'b0;
            done_q  <= 1'b0;
          end else begin
            state_q <= state_d;
            if (run_start | (state_d == ST_IDLE)) begin
              abort_q <= 1'b0;
            end else if (abort_any_s) begin
              abort_q <= 1'b1;
            end
            if (run_start) begin
              done_q <= 1'b0;
            end else if (busy_s & (state_d == ST_IDLE)) begin
              done_q <= 1'b1;
            end
          end
        end

        // Register the next candidate one cycle ahead
        assign lowest_s = queued_s & (~queued_s + 1'b1);

        always @(*) begin
          lowest_index_s  = 4'd0;
          lowest_weight_s = {WEIGHT_W{1'b0}};
          for (k = 0; k < MEMS; k = k + 1) begin
            lowest_index_s = lowest_index_s | ({4{lowest_s[k]}} & k[3:0]);
            lowest_weight_s = lowest_weight_s |
                ({WEIGHT_W{lowest_s[k]}} & cfg_weight[(FIRST+k)*WEIGHT_W+:WEIGHT_W]);
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cand_valid_q <= 1'b0;
          end else begin
            cand_valid_q <= queued_any_s & ~change_s;
          end
        end

        always @(posedge clk) begin
          cand_index_q  <= lowest_index_s;
          cand_weight_q <= lowest_weight_s;
        end

        // Keep one result code per memory
        for (m = 0; m < MEMS; m = m + 1) begin : g_mem
          reg  [RES_STORE_W-1:0] result_q;
          wire                   cand_here_s = (cand_index_q == m);
          wire                   report_here_s = testing_s[m] & report_s & (report_mem_s == m);

          assign queued_s[m]  = (result_q == RES_QUEUED[RES_STORE_W-1:0]);
          assign testing_s[m] = (result_q == RES_TESTING[RES_STORE_W-1:0]);

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              result_q <= RES_NOT_RUN[RES_STORE_W-1:0];
            end else if (run_start) begin
              result_q <= cfg_run_sel[FIRST+m] ? RES_QUEUED[RES_STORE_W-1:0] :
                  RES_NOT_RUN[RES_STORE_W-1:0];
            end else if (queued_s[m] & (end_queue_s | (skip_s & cand_here_s))) begin
              result_q <= RES_NOT_RUN[RES_STORE_W-1:0];
            end else if (queued_s[m] & admit_s & cand_here_s) begin
              result_q <= RES_TESTING[RES_STORE_W-1:0];
            end else if (testing_s[m] & abort_form_s) begin
              result_q <= RES_ABORTED[RES_STORE_W-1:0];
            end else if (testing_s[m] & batch_end_s) begin
              if (ctrl_batch_fail[c*16+m]) result_q <= RES_FAIL[RES_STORE_W-1:0];
              else if (ctrl_batch_early[c]) result_q <= RES_ABORTED[RES_STORE_W-1:0];
              else result_q <= RES_PASS[RES_STORE_W-1:0];
            end else if (testing_s[m] & checked_s & ~ctrl_batch_fail[c*16+m]) begin
              result_q <= RES_PASS[RES_STORE_W-1:0];
            end else if (report_here_s) begin
              result_q <= report_result_s;
            end
          end

          // Only memories with spares can end with the not-reproduced flag
          if (REPAIRABLE != 0) begin : g_flag
            reg flag_q;

            always @(posedge clk or negedge rst_n) begin
              if (!rst_n) begin
                flag_q <= 1'b0;
              end else if (run_start) begin
                flag_q <= 1'b0;
              end else if (report_here_s & not_reproduced_s) begin
                flag_q <= 1'b1;
              end
            end

            assign sched_result[(FIRST+m)*RES_W+:RES_W] = {flag_q, result_q};
          end else begin : g_no_flag
            assign sched_result[(FIRST+m)*RES_W+:RES_W] = {1'b0, result_q};
          end
        end

        if (MEMS < 16) begin : g_pad
          wire fail_pad_unused = |ctrl_batch_fail[c*16+MEMS+:16-MEMS];
        end

        // Hand the batch to the controller
        assign ctrl_batch_start[c] = close_s;
        assign ctrl_batch_mask[c*16+:16] = {{(16 - MEMS) {1'b0}}, testing_s};

        // Pass batch aborts and every hold abort
        // A hold abort also reaches a controller that is admitting or waiting between batches, so it
        // can flag WRAPPER_ABORT while its engine is idle.
        assign ctrl_abort[c] = (run_abort[c] & (state_q == ST_RUN)) | (cl_hold[c] & abort_now_s);

        assign fail_evt_s[c] = (batch_end_s & (|(testing_s & ctrl_batch_fail[c*16+:MEMS]))) |
            (report_s & not_reproduced_s);
        assign unrep_evt_s[c] = report_s & (report_result_s == RES_UNREPAIRABLE[RES_STORE_W-1:0]);
        assign abort_pending_s[c] = abort_q;
        assign abort_pending_d[c] = ~run_start & (state_d != ST_IDLE) & (abort_q | abort_any_s);
        assign abort_seen_s[c] = abort_any_s;

        assign sched_busy[c] = busy_s;
        assign sched_done[c] = done_q;
        assign sched_done_evt[c] = busy_s & (state_d == ST_IDLE);

        assign cand_weight_all_s[c*WEIGHT_W+:WEIGHT_W] = cand_weight_q;
        assign batch_weight_all_s[c*BATCH_W+:BATCH_W] = batch_weight_q;
        assign release_all_s[c] = release_s;
        assign admit_all_s[c] = admit_s;
      end else begin : g_absent
        assign cand_weight_all_s[c*WEIGHT_W+:WEIGHT_W] = {WEIGHT_W{1'b0}};
        assign batch_weight_all_s[c*BATCH_W+:BATCH_W]  = {BATCH_W{1'b0}};
        assign release_all_s[c]                        = 1'b0;
        assign admit_all_s[c]                          = 1'b0;
      end
    end
  endgenerate

  // Report aborts once the last aborted controller is idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (run_start) begin
      aborted_q <= 1'b0;
    end else if (|abort_seen_s) begin
      aborted_q <= 1'b1;
    end
  end

  assign sched_aborted   = aborted_q;
  assign sched_abort_evt = ((|abort_pending_s) | (|abort_seen_s)) & ~(|abort_pending_d);
  assign sched_fail_evt  = |fail_evt_s;
  assign sched_unrep_evt = |unrep_evt_s;

endmodule
