// Register map and arbiter

module wm_regmap (
    clk,
    rst_n,
    rq_valid,
    rq_write,
    rq_addr,
    rq_wdata,
    rq_grant,
    rs_rdata,
    rs_err,
    run_start,
    run_abort,
    cfg_budget,
    cfg_run_sel,
    cfg_weight,
    sched_result,
    sched_busy,
    sched_done,
    sched_aborted,
    sched_done_evt,
    sched_fail_evt,
    sched_unrep_evt,
    sched_abort_evt,
    repair_ready,
    fuse_busy,
    cl_hold,
    fuse_program,
    rsel_go,
    rsel_mem,
    rsel_busy,
    repair_data,
    fstat_used,
    fstat_flags,
    fuse_done_evt,
    fuse_err_evt,
    ps_we,
    ps_waddr,
    ps_wdata,
    ps_rd,
    ps_raddr,
    ps_rdata,
    ctrl_cfg,
    ctrl_pause,
    ctrl_diag_start,
    ctrl_stop_at,
    ctrl_fifo_pop,
    ctrl_readout_go,
    ctrl_readout_collar,
    ctrl_readout_window,
    ctrl_diag_head,
    ctrl_diag_head_valid,
    ctrl_diag_map,
    ctrl_diag_count,
    ctrl_diag_overflow,
    ctrl_diag_stopped,
    ctrl_diag_filled,
    ctrl_diag_dropped,
    ctrl_overflow_evt,
    ctrl_readout_busy,
    ctrl_readout_data,
    ctrl_state,
    ctrl_element,
    ctrl_wrapper_abort,
    ctrl_repair_status,
    cfg_ift_enable,
    cfg_ift_period,
    cfg_ift_wait,
    cfg_ift_elig,
    ift_restart,
    ift_kick,
    ift_loss_ack,
    ift_take,
    ift_want,
    ift_busy,
    ift_lost,
    ift_outcome,
    ift_memory,
    ift_count,
    ift_fail_evt,
    ift_other_evt,
    irq
);

  parameter integer NC = 4;
  parameter integer NM = 48;
  parameter [7:0] CL_SHAPE = 8'h90;
  parameter [19:0] CL_MEMS = 20'h84108;
  parameter integer FULL = 1;
  parameter integer INFIELD = 0;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"
  `include "wm_cluster.vh"
  `include "wm_repair.vh"
  `include "wm_infield.vh"

  input clk;
  input rst_n;

  // requesters: 0 APB, 1+c WDR_REG of cluster c
  input [NUM_REQ-1:0] rq_valid;
  input [NUM_REQ-1:0] rq_write;
  input [NUM_REQ*REG_ADDR_W-1:0] rq_addr;
  input [NUM_REQ*REG_DATA_W-1:0] rq_wdata;
  output [NUM_REQ-1:0] rq_grant;
  output [REG_DATA_W-1:0] rs_rdata;
  output rs_err;

  // run control
  output run_start;
  output [NC-1:0] run_abort;
  output [BUDGET_W-1:0] cfg_budget;
  output [NM-1:0] cfg_run_sel;
  output [NM*WEIGHT_W-1:0] cfg_weight;
  input [NM*RES_W-1:0] sched_result;
  input [NC-1:0] sched_busy;
  input [NC-1:0] sched_done;
  input sched_aborted;
  input [NC-1:0] sched_done_evt;
  input sched_fail_evt;
  input sched_unrep_evt;
  input sched_abort_evt;
  input repair_ready;
  input fuse_busy;
  input [NC-1:0] cl_hold;

  // fuse controller
  output fuse_program;
  output rsel_go;
  output [MEM_IDX_W-1:0] rsel_mem;
  input rsel_busy;
  input [2*REG_DATA_W-1:0] repair_data;
  input [FUSE_USED_W-1:0] fstat_used;
  input [FSTAT_FLAGS_W-1:0] fstat_flags;
  input fuse_done_evt;
  input fuse_err_evt;

  // program store
  output ps_we;
  output [PROG_ADDR_W-1:0] ps_waddr;
  output [ELEM_W-1:0] ps_wdata;
  output ps_rd;
  output [PROG_ADDR_W-1:0] ps_raddr;
  input [ELEM_W-1:0] ps_rdata;

  // controllers
  output [NC*CFG_W-1:0] ctrl_cfg;
  output [NC*PAUSE_W-1:0] ctrl_pause;
  output [NC*DIAG_N_W-1:0] ctrl_diag_start;
  output [NC*STOP_AT_W-1:0] ctrl_stop_at;
  output [NC-1:0] ctrl_fifo_pop;
  output [NC-1:0] ctrl_readout_go;
  output [NC*ROUT_COLLAR_W-1:0] ctrl_readout_collar;
  output [NC*ROUT_WINDOW_W-1:0] ctrl_readout_window;
  input [NC*STOP_AT_W-1:0] ctrl_diag_head;
  input [NC-1:0] ctrl_diag_head_valid;
  input [NC*MAX_MEMS-1:0] ctrl_diag_map;
  input [NC*DIAG_COUNT_W-1:0] ctrl_diag_count;
  input [NC-1:0] ctrl_diag_overflow;
  input [NC-1:0] ctrl_diag_stopped;
  input [NC-1:0] ctrl_diag_filled;
  input [NC*DROP_W-1:0] ctrl_diag_dropped;
  input [NC-1:0] ctrl_overflow_evt;
  input [NC-1:0] ctrl_readout_busy;
  input [NC*REG_DATA_W-1:0] ctrl_readout_data;
  input [NC*CST_W-1:0] ctrl_state;
  input [NC*ELEM_IDX_W-1:0] ctrl_element;
  input [NC-1:0] ctrl_wrapper_abort;
  input [NC*RSTAT_W-1:0] ctrl_repair_status;

  // in-field sequencer
  output cfg_ift_enable;
  output [IFT_PERIOD_W-1:0] cfg_ift_period;
  output [IFT_WAIT_W-1:0] cfg_ift_wait;
  output [NM-1:0] cfg_ift_elig;
  output ift_restart;
  output ift_kick;
  output ift_loss_ack;
  output ift_take;
  input ift_want;
  input ift_busy;
  input ift_lost;
  input [IFT_OUT_W-1:0] ift_outcome;
  input [MEM_IDX_W-1:0] ift_memory;
  input [IFT_COUNT_W-1:0] ift_count;
  input ift_fail_evt;
  input ift_other_evt;

  output irq;

  localparam integer WEIGHT_WORDS = (NM * WEIGHT_W + 31) / 32;
  localparam integer SEL_WORDS = (NM + 31) / 32;
  localparam [IRQ_W-1:0] IRQ_DONE_MASK = (1 << NC) - 1;
  localparam [IRQ_W-1:0] IRQ_IFT_MASK = (INFIELD != 0) ?
      ((1 << IRQ_IFT_FAIL_BIT) | (1 << IRQ_IFT_OTHER_BIT)) : 0;
  localparam [IRQ_W-1:0] IRQ_LIVE_MASK = IRQ_DONE_MASK | (1 << IRQ_FAIL_BIT) |
      (1 << IRQ_UNREPAIRABLE_BIT) | (1 << IRQ_OVERFLOW_BIT) | (1 << IRQ_FUSE_DONE_BIT) |
      (1 << IRQ_FUSE_ERR_BIT) | (1 << IRQ_ABORT_BIT) | IRQ_IFT_MASK;
  localparam [31:0] BUILD_SHAPE_MASK = (32'd1 << (BUILD_SHAPE_W * NC)) - 32'd1;
  localparam [31:0] BUILD_VALUE = (((FULL != 0) ? 32'd1 : 32'd0) << BUILD_FULL_BIT) |
      (((INFIELD != 0) ? 32'd1 : 32'd0) << BUILD_INFIELD_BIT) |
      ((NM & 32'h7F) << BUILD_MEMS_LSB) | (NC & 32'h7) |
      (({24'd0, CL_SHAPE} & BUILD_SHAPE_MASK) << BUILD_SHAPES_LSB);
  localparam [NUM_REQ-1:0] REQ_LIVE = (FULL != 0) ? {NUM_REQ{1'b1}} : {{(NUM_REQ - 1) {1'b1}}, 1'b0};

  integer                  i;

  // Grant lowest requester
  wire    [   NUM_REQ-1:0] arb_grant_s;
  reg                      acc_write_s;
  reg     [REG_ADDR_W-1:0] acc_addr_s;
  reg     [REG_DATA_W-1:0] acc_wdata_s;
  wire                     acc_valid_s;
  wire    [   NUM_REQ-1:0] req_valid_s = rq_valid & REQ_LIVE;

  assign arb_grant_s = req_valid_s & (~req_valid_s + 5'd1);
  assign acc_valid_s = |req_valid_s;
  assign rq_grant    = arb_grant_s;

  always @(*) begin
    acc_write_s = 1'b0;
    acc_addr_s  = 10'd0;
    acc_wdata_s = 32'd0;
    for (i = 0; i < NUM_REQ; i = i + 1) begin
      acc_write_s = acc_write_s | (arb_grant_s[i] & rq_write[i]);
      acc_addr_s  = acc_addr_s | ({10{arb_grant_s[i]}} & rq_addr[i*REG_ADDR_W+:REG_ADDR_W]);
      acc_wdata_s = acc_wdata_s | ({32{arb_grant_s[i]}} & rq_wdata[i*REG_DATA_W+:REG_DATA_W]);
    end
  end

  // Decode address
  wire [5:0] acc_glob_s = acc_addr_s[5:0];
  wire [1:0] acc_ctrl_s = acc_addr_s[5:4];
  wire [3:0] acc_creg_s = acc_addr_s[3:0];
  wire acc_in_glob_s = (acc_addr_s[9:6] == 4'd0);
  wire acc_in_ctrl_s = (acc_addr_s[9:6] == 4'd1);

  wire sel_id_s = acc_in_glob_s & (acc_glob_s == REG_ID[5:0]);
  wire sel_build_s = acc_in_glob_s & (acc_glob_s == REG_BUILD[5:0]);
  wire sel_run_ctrl_s = acc_in_glob_s & (acc_glob_s == REG_RUN_CTRL[5:0]);
  wire sel_status_s = acc_in_glob_s & (acc_glob_s == REG_STATUS[5:0]);
  wire sel_run_err_s = acc_in_glob_s & (acc_glob_s == REG_RUN_ERR[5:0]);
  wire sel_irq_status_s = acc_in_glob_s & (acc_glob_s == REG_IRQ_STATUS[5:0]);
  wire sel_irq_enable_s = acc_in_glob_s & (acc_glob_s == REG_IRQ_ENABLE[5:0]);
  wire sel_budget_s = acc_in_glob_s & (acc_glob_s == REG_BUDGET[5:0]);
  wire sel_run_sel_s = acc_in_glob_s & (acc_glob_s[5:1] == REG_RUN_SEL0[5:1]);
  wire sel_weight_s = acc_in_glob_s & (acc_glob_s[5:3] == REG_WEIGHT0[5:3]);
  wire sel_result_s = acc_in_glob_s & (acc_glob_s[5:3] == REG_RESULT0[5:3]);
  wire sel_prog_s = acc_in_glob_s & acc_glob_s[5] & ~(acc_glob_s[4] & acc_glob_s[3]);
  wire sel_fuse_ctrl_s = (FULL != 0) & acc_in_glob_s & (acc_glob_s == REG_FUSE_CTRL[5:0]);
  wire sel_fuse_status_s = (FULL != 0) & acc_in_glob_s & (acc_glob_s == REG_FUSE_STATUS[5:0]);
  wire sel_repair_sel_s = (FULL != 0) & acc_in_glob_s & (acc_glob_s == REG_REPAIR_SEL[5:0]);
  wire sel_repair_data_s = (FULL != 0) & acc_in_glob_s &
      ((acc_glob_s == REG_REPAIR_DATA0[5:0]) | (acc_glob_s == REG_REPAIR_DATA1[5:0]));
  wire sel_ift_s = (INFIELD != 0) & acc_in_glob_s & (acc_glob_s[5:3] == REG_IFT_CTRL[5:3]);
  wire sel_ctrl_s = acc_in_ctrl_s &
      ((acc_creg_s <= CREG_CTRL_STATUS) | ((FULL != 0) & (acc_creg_s == CREG_REPAIR_STATUS)));

  wire acc_mapped_s = sel_id_s | sel_build_s | sel_run_ctrl_s | sel_status_s | sel_run_err_s |
      sel_irq_status_s | sel_irq_enable_s | sel_budget_s | sel_run_sel_s | sel_weight_s |
      sel_result_s | sel_prog_s | sel_ctrl_s | sel_fuse_ctrl_s | sel_fuse_status_s |
      sel_repair_sel_s | sel_repair_data_s | sel_ift_s;

  // Classify access type and protection
  wire creg_ro_s = (acc_creg_s == CREG_DIAG_HEAD) | (acc_creg_s == CREG_DIAG_MAP) |
      (acc_creg_s == CREG_DIAG_STATUS) | (acc_creg_s == CREG_READOUT_DATA) |
      (acc_creg_s == CREG_CTRL_STATUS) | (acc_creg_s == CREG_REPAIR_STATUS);
  wire acc_ro_s = sel_id_s | sel_build_s | sel_status_s | sel_run_err_s | sel_result_s |
      (sel_ctrl_s & creg_ro_s) | sel_fuse_status_s | sel_repair_data_s |
      (sel_ift_s & (acc_glob_s == REG_IFT_STATUS[5:0]));
  wire prot_p_s = sel_budget_s | sel_run_sel_s | sel_weight_s;
  wire prot_b_s = sel_ctrl_s & (acc_creg_s <= CREG_STOP_AT);
  wire prot_r_s = sel_ctrl_s & (acc_creg_s == CREG_READOUT_CTRL);
  wire prot_f_s = sel_fuse_ctrl_s | sel_repair_sel_s;

  wire [3:0] busy_all_s;
  wire [3:0] stopped_all_s;
  wire [3:0] sweep_all_s;
  wire [NC-1:0] store_busy_s;
  wire [NC-1:0] algo_bad_s;
  wire [NC-1:0] held_sel_s;

  assign busy_all_s    = {{(4 - NC) {1'b0}}, sched_busy};
  assign stopped_all_s = {{(4 - NC) {1'b0}}, ctrl_diag_stopped};
  assign sweep_all_s   = {{(4 - NC) {1'b0}}, ctrl_readout_busy};

  reg run_start_q;
  wire any_busy_s = |sched_busy | run_start_q;
  wire fuse_locked_s = any_busy_s | fuse_busy | rsel_busy | ~repair_ready | ift_busy;
  wire ctrl_busy_s = busy_all_s[acc_ctrl_s];
  wire ctrl_stopped_s = stopped_all_s[acc_ctrl_s];
  wire ctrl_sweep_s = sweep_all_s[acc_ctrl_s];

  // Check start
  reg [RUN_ERR_W-1:0] start_reason_s;
  wire start_req_s = sel_run_ctrl_s & acc_write_s & acc_wdata_s[RUN_CTRL_START_BIT];

  always @(*) begin
    if (any_busy_s) start_reason_s = RUN_ERR_ACTIVE;
    else if (!repair_ready) start_reason_s = RUN_ERR_NOT_READY;
    else if (fuse_busy | rsel_busy) start_reason_s = RUN_ERR_FUSE;
    else if (|algo_bad_s) start_reason_s = RUN_ERR_ALGO;
    else if (|held_sel_s) start_reason_s = RUN_ERR_HELD;
    else if (ift_busy) start_reason_s = RUN_ERR_INFIELD;
    else start_reason_s = RUN_ERR_NONE;
  end

  wire start_refused_s = start_req_s & (start_reason_s != RUN_ERR_NONE);

  wire wr_refused_s = acc_write_s & (acc_ro_s | (prot_p_s & any_busy_s) |
      (sel_prog_s & (|store_busy_s)) | (prot_b_s & ctrl_busy_s) |
      (prot_r_s & (~ctrl_stopped_s | ctrl_sweep_s)) | (prot_f_s & fuse_locked_s) |
      start_refused_s);
  assign rs_err = acc_valid_s & (~acc_mapped_s | wr_refused_s);

  // Enable writes per register from its own select and protection
  // A granted write selects exactly one register, so each enable needs only the refusals of its
  // own register, which keeps the wide accept term of the error answer off the enables.
  wire          acc_read_s = acc_valid_s & ~acc_write_s;
  wire          wr_idle_s = acc_write_s & ~any_busy_s;

  // Register run control pulses
  // The start reaches every controller and scheduler slot, so it leaves a flop of its own.
  // The aborts take the same stage to keep their order, and the pending start counts as busy
  // so that no access in between passes the busy checks.
  reg  [NC-1:0] run_abort_q;
  wire [NC-1:0] run_abort_s;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_abort
      assign run_abort_s[c] = acc_write_s & sel_run_ctrl_s & ~start_refused_s &
          (acc_wdata_s[RUN_CTRL_ABORT_ALL_BIT] | acc_wdata_s[RUN_CTRL_ABORT_LSB+c]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_start_q <= 1'b0;
      run_abort_q <= {NC{1'b0}};
    end else begin
      run_start_q <= start_req_s & ~start_refused_s;
      run_abort_q <= run_abort_s;
    end
  end

  assign run_start = run_start_q;
  assign run_abort = run_abort_q;

  // Stage the write data for the latch fields
  // The fields are latches, open in the high phase after the write edge, so their data comes
  // from this register, which loads on that edge and holds until the next write. The program
  // store's words take the same staged data.
  wire [31:0] wdata_q;
  reg         load_reset_q;

  wm_gated_reg #(
      .WIDTH    (32),
      .HAS_RESET(0)
  ) u_wdata (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (acc_write_s),
      .d    (acc_wdata_s),
      .q    (wdata_q)
  );

  // Hold the reset values on the buses until the first edge after reset, when the fields
  // close for the last time on them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_reset_q <= 1'b1;
    end else begin
      load_reset_q <= 1'b0;
    end
  end

  // Load reset values while in reset
  // Configuration fields have no reset flops. They load these buses through their gates while
  // rst_n is low, one bus per reset bit value, shared by every field.
  wire [31:0] load_clear_s = wdata_q & {32{~load_reset_q}};
  wire [31:0] load_set_s = wdata_q | {32{load_reset_q}};
  wire [BUDGET_W-1:0] load_budget_s = (load_set_s[BUDGET_W-1:0] & BUDGET_RESET) |
      (load_clear_s[BUDGET_W-1:0] & ~BUDGET_RESET);
  wire [PAUSE_W-1:0] load_pause_s = (load_set_s[PAUSE_W-1:0] & PAUSE_RESET) |
      (load_clear_s[PAUSE_W-1:0] & ~PAUSE_RESET);
  wire load_spare_unused = |{load_set_s, load_clear_s};

  // Track last refusal
  reg [RUN_ERR_W-1:0] run_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_err_q <= RUN_ERR_NONE;
    end else if (start_req_s) begin
      run_err_q <= start_reason_s;
    end
  end

  // Set and clear interrupt status
  reg  [IRQ_W-1:0] irq_status_q;
  wire [IRQ_W-1:0] irq_enable_s;
  wire [IRQ_W-1:0] irq_set_s;
  wire [      3:0] done_evt_all_s;
  wire [   NC-1:0] overflow_any_s;

  assign done_evt_all_s = {{(4 - NC) {1'b0}}, sched_done_evt};
  assign overflow_any_s = ctrl_overflow_evt;
  assign irq_set_s = ({{(IRQ_W - 4) {1'b0}}, done_evt_all_s} << IRQ_DONE_LSB) |
      ({{(IRQ_W - 1) {1'b0}}, sched_fail_evt} << IRQ_FAIL_BIT) |
      ({{(IRQ_W - 1) {1'b0}}, sched_unrep_evt} << IRQ_UNREPAIRABLE_BIT) |
      ({{(IRQ_W - 1) {1'b0}}, |overflow_any_s} << IRQ_OVERFLOW_BIT) |
      ({{(IRQ_W - 1) {1'b0}}, sched_abort_evt} << IRQ_ABORT_BIT) |
      ({{(IRQ_W - 1) {1'b0}}, fuse_done_evt} << IRQ_FUSE_DONE_BIT) |
      ({{(IRQ_W - 1) {1'b0}}, fuse_err_evt} << IRQ_FUSE_ERR_BIT) |
      ({{(IRQ_W - 1) {1'b0}}, ift_fail_evt} << IRQ_IFT_FAIL_BIT) |
      ({{(IRQ_W - 1) {1'b0}}, ift_other_evt} << IRQ_IFT_OTHER_BIT);

  wire irq_clear_en_s = acc_write_s & sel_irq_status_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
    end else begin
      irq_status_q <= ((irq_status_q & ~({IRQ_W{irq_clear_en_s}} & acc_wdata_s[IRQ_W-1:0])) |
          irq_set_s) & IRQ_LIVE_MASK;
    end
  end

  // Store the in-field enables only where the in-field test is built
  localparam integer IRQ_STORED_W = (INFIELD != 0) ? IRQ_W : IRQ_IFT_FAIL_BIT;

  wm_regmap_field #(
      .WIDTH(IRQ_STORED_W)
  ) u_irq_enable (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (acc_write_s & sel_irq_enable_s),
      .d    (load_clear_s[IRQ_STORED_W-1:0] & IRQ_LIVE_MASK[IRQ_STORED_W-1:0]),
      .q    (irq_enable_s[IRQ_STORED_W-1:0])
  );

  generate
    if (IRQ_STORED_W < IRQ_W) begin : g_irq_enable_pad
      assign irq_enable_s[IRQ_W-1:IRQ_STORED_W] = {(IRQ_W - IRQ_STORED_W) {1'b0}};
    end
  endgenerate

  assign irq = |(irq_status_q & irq_enable_s);

  // Budget
  wm_regmap_field #(
      .WIDTH(BUDGET_W)
  ) u_budget (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (wr_idle_s & sel_budget_s),
      .d    (load_budget_s),
      .q    (cfg_budget)
  );

  // Decode the table word index
  // The run selection, weight and result tables share one decode for writes and reads.
  localparam integer TABLE_WORDS = 8;

  wire [TABLE_WORDS-1:0] table_word_s;

  genvar w;
  generate
    for (w = 0; w < TABLE_WORDS; w = w + 1) begin : g_table_word
      assign table_word_s[w] = (acc_glob_s[2:0] == w);
    end
  endgenerate

  // Run selection words
  wire [63:0] run_sel_all_s;

  generate
    for (w = 0; w < SEL_WORDS; w = w + 1) begin : g_run_sel
      localparam integer SW = (NM - 32 * w > 32) ? 32 : NM - 32 * w;
      wm_regmap_field #(
          .WIDTH(SW)
      ) u_sel (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (wr_idle_s & sel_run_sel_s & (acc_glob_s[0] == w)),
          .d    (load_clear_s[SW-1:0]),
          .q    (cfg_run_sel[32*w+:SW])
      );
    end
  endgenerate

  assign run_sel_all_s = {{(64 - NM) {1'b0}}, cfg_run_sel};

  // Weight words
  wire [NUM_WEIGHT_REGS*32-1:0] weight_all_s;

  generate
    for (w = 0; w < WEIGHT_WORDS; w = w + 1) begin : g_weight
      localparam integer WW = (NM * WEIGHT_W - 32 * w > 32) ? 32 : NM * WEIGHT_W - 32 * w;
      wire [WW-1:0] load_weight_s = (load_set_s[WW-1:0] & WEIGHT_RESET[WW-1:0]) |
          (load_clear_s[WW-1:0] & ~WEIGHT_RESET[WW-1:0]);

      wm_regmap_field #(
          .WIDTH(WW)
      ) u_weight (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (wr_idle_s & sel_weight_s & table_word_s[w]),
          .d    (load_weight_s),
          .q    (cfg_weight[32*w+:WW])
      );
    end
  endgenerate

  assign weight_all_s = {{(NUM_WEIGHT_REGS * 32 - NM * WEIGHT_W) {1'b0}}, cfg_weight};

  wire [NUM_RESULT_REGS*32-1:0] result_all_s;
  assign result_all_s = {{(NUM_RESULT_REGS * 32 - NM * RES_W) {1'b0}}, sched_result};

  // Fuse programming and REPAIR_SEL reads
  wire                 wr_fuse_s = acc_write_s & ~fuse_locked_s;
  wire [MEM_IDX_W-1:0] repair_sel_s;

  generate
    if (FULL != 0) begin : g_repair_sel
      wm_regmap_field #(
          .WIDTH(MEM_IDX_W)
      ) u_repair_sel (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (wr_fuse_s & sel_repair_sel_s),
          .d    (load_clear_s[RSEL_MEM_LSB+:MEM_IDX_W]),
          .q    (repair_sel_s)
      );
    end else begin : g_no_repair_sel
      assign repair_sel_s = {MEM_IDX_W{1'b0}};
    end
  endgenerate

  assign fuse_program = wr_fuse_s & sel_fuse_ctrl_s & acc_wdata_s[FUSE_CTRL_PROGRAM_BIT];
  assign rsel_go      = wr_fuse_s & sel_repair_sel_s & acc_wdata_s[RSEL_GO_BIT];
  assign rsel_mem     = acc_wdata_s[RSEL_MEM_LSB+:MEM_IDX_W];

  // In-field registers
  // Run starts, accepted FUSE_CTRL and REPAIR_SEL writes and in-field requests are arbitrated
  // here in one cycle. A software request accepted in the cycle of a take wins, and the
  // in-field request stays pending.
  wire [31:0] ift_rdata_s;

  generate
    if (INFIELD != 0) begin : g_ift
      localparam [IFT_WAIT_W-1:0] WAIT_RESET = IFT_WAIT_RESET;

      wire [2:0] ift_word_s = acc_glob_s[2:0];
      wire wr_ift_s = acc_write_s & sel_ift_s;
      wire wr_ift_ctrl_s = wr_ift_s & (ift_word_s == REG_IFT_CTRL[2:0]);
      wire wr_ift_period_s = wr_ift_s & (ift_word_s == REG_IFT_PERIOD[2:0]);
      wire wr_ift_wait_s = wr_ift_s & (ift_word_s == REG_IFT_WAIT[2:0]);
      wire start_accept_s = start_req_s & ~start_refused_s;
      wire [IFT_WAIT_W-1:0] load_wait_s = (load_set_s[IFT_WAIT_W-1:0] & WAIT_RESET) |
          (load_clear_s[IFT_WAIT_W-1:0] & ~WAIT_RESET);
      wire [63:0] elig_all_s;
      wire [63:0] fail_all_s;
      reg [NM-1:0] fail_q;
      reg [31:0] status_word_s;

      wm_regmap_field #(
          .WIDTH(1)
      ) u_enable (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (wr_ift_ctrl_s),
          .d    (load_clear_s[IFT_CTRL_ENABLE_BIT]),
          .q    (cfg_ift_enable)
      );

      wm_regmap_field #(
          .WIDTH(IFT_PERIOD_W)
      ) u_period (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (wr_ift_period_s),
          .d    (load_clear_s[IFT_PERIOD_W-1:0]),
          .q    (cfg_ift_period)
      );

      wm_regmap_field #(
          .WIDTH(IFT_WAIT_W)
      ) u_wait (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (wr_ift_wait_s),
          .d    (load_wait_s),
          .q    (cfg_ift_wait)
      );

      for (w = 0; w < SEL_WORDS; w = w + 1) begin : g_elig
        localparam integer EW = (NM - 32 * w > 32) ? 32 : NM - 32 * w;
        localparam [2:0] ELIG_WORD = (w == 0) ? REG_IFT_ELIG0[2:0] : REG_IFT_ELIG1[2:0];

        wm_regmap_field #(
            .WIDTH(EW)
        ) u_elig (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_ift_s & (ift_word_s == ELIG_WORD)),
            .d    (load_clear_s[EW-1:0]),
            .q    (cfg_ift_elig[32*w+:EW])
        );
      end

      // Set and clear the sticky fail bits
      for (w = 0; w < NM; w = w + 1) begin : g_fail
        localparam [2:0] FAIL_WORD = (w < 32) ? REG_IFT_FAIL0[2:0] : REG_IFT_FAIL1[2:0];

        wire clear_s = wr_ift_s & (ift_word_s == FAIL_WORD) & acc_wdata_s[w%32];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fail_q[w] <= 1'b0;
          end else if (ift_fail_evt && ift_memory == w) begin
            fail_q[w] <= 1'b1;
          end else if (clear_s) begin
            fail_q[w] <= 1'b0;
          end
        end
      end

      assign elig_all_s = {{(64 - NM) {1'b0}}, cfg_ift_elig};
      assign fail_all_s = {{(64 - NM) {1'b0}}, fail_q};

      always @(*) begin
        status_word_s                                  = 32'd0;
        status_word_s[IFT_STAT_BUSY_BIT]               = ift_busy;
        status_word_s[IFT_STAT_LOST_BIT]               = ift_lost;
        status_word_s[IFT_STAT_OUTCOME_LSB+:IFT_OUT_W] = ift_outcome;
        status_word_s[IFT_STAT_MEMORY_LSB+:MEM_IDX_W]  = ift_memory;
        status_word_s[IFT_STAT_COUNT_LSB+:IFT_COUNT_W] = ift_count;
      end

      assign ift_rdata_s = {32{sel_ift_s}} & (
          ({32{ift_word_s == REG_IFT_CTRL[2:0]}} &
           {{(31 - IFT_CTRL_ENABLE_BIT) {1'b0}}, cfg_ift_enable}) |
          ({32{ift_word_s == REG_IFT_PERIOD[2:0]}} &
           {{(32 - IFT_PERIOD_W) {1'b0}}, cfg_ift_period}) |
          ({32{ift_word_s == REG_IFT_WAIT[2:0]}} & {{(32 - IFT_WAIT_W) {1'b0}}, cfg_ift_wait}) |
          ({32{ift_word_s == REG_IFT_ELIG0[2:0]}} & elig_all_s[31:0]) |
          ({32{ift_word_s == REG_IFT_ELIG1[2:0]}} & elig_all_s[63:32]) |
          ({32{ift_word_s == REG_IFT_FAIL0[2:0]}} & fail_all_s[31:0]) |
          ({32{ift_word_s == REG_IFT_FAIL1[2:0]}} & fail_all_s[63:32]) |
          ({32{ift_word_s == REG_IFT_STATUS[2:0]}} & status_word_s));

      assign ift_restart = wr_ift_period_s;
      assign ift_kick = wr_ift_ctrl_s & acc_wdata_s[IFT_CTRL_ENABLE_BIT] &
          acc_wdata_s[IFT_CTRL_KICK_BIT];
      assign ift_loss_ack = wr_ift_ctrl_s & acc_wdata_s[IFT_CTRL_LOSS_ACK_BIT];
      assign ift_take = ift_want & ~any_busy_s & ~fuse_busy & ~rsel_busy & repair_ready &
          ~(|cl_hold) & ~start_accept_s & ~fuse_program & ~rsel_go;
    end else begin : g_no_ift
      wire ift_unused = |{ift_want, ift_busy, ift_lost, ift_outcome, ift_memory, ift_count,
          ift_fail_evt, ift_other_evt};

      assign cfg_ift_enable = 1'b0;
      assign cfg_ift_period = {IFT_PERIOD_W{1'b0}};
      assign cfg_ift_wait   = {IFT_WAIT_W{1'b0}};
      assign cfg_ift_elig   = {NM{1'b0}};
      assign ift_restart    = 1'b0;
      assign ift_kick       = 1'b0;
      assign ift_loss_ack   = 1'b0;
      assign ift_take       = 1'b0;
      assign ift_rdata_s    = 32'd0;
    end
  endgenerate

  // Program store access
  assign ps_we    = acc_write_s & sel_prog_s & ~(|store_busy_s);
  assign ps_waddr = acc_glob_s[PROG_ADDR_W-1:0];
  assign ps_wdata = load_clear_s[ELEM_W-1:0];
  assign ps_rd    = acc_read_s & sel_prog_s;
  assign ps_raddr = acc_glob_s[PROG_ADDR_W-1:0];

  // Controller blocks
  wire [      4*32-1:0] ctrl_rdata_s;
  wire [CREG_COUNT-1:0] creg_read_s;

  genvar r;
  generate
    for (r = 0; r < CREG_COUNT; r = r + 1) begin : g_creg_read
      assign creg_read_s[r] = (acc_creg_s == r);
    end
  endgenerate

  generate
    for (c = 0; c < 4; c = c + 1) begin : g_ctrl
      if (c < NC) begin : g_built
        localparam integer FIRST = wm_cl_first(CL_MEMS, c);
        localparam integer MEMS = wm_cl_mems(CL_MEMS, c);
        localparam integer SHAPE = wm_cl_shape(CL_SHAPE, c);
        localparam integer REPAIRABLE = wm_shape_repairable(SHAPE);
        localparam integer CFG_STORED_W = (FULL != 0 && REPAIRABLE != 0) ? CFG_W : CFG_BASE_W;

        // Reset a ROM controller to ROM read, the one algorithm it accepts
        localparam [CFG_W-1:0] CFG_ROM_RESET = {{(CFG_W - ALGO_W) {1'b0}}, ALGO_ROM_READ}
            << CFG_ALGO_LSB;
        localparam [CFG_W-1:0] CFG_RESET = (SHAPE == SHAPE_R32) ? CFG_ROM_RESET : {CFG_W{1'b0}};

        wire acc_this_s = sel_ctrl_s & (acc_ctrl_s == c);
        wire wr_ctrl_s = acc_write_s & acc_this_s & ~sched_busy[c];
        wire                 wr_readout_s = acc_write_s & acc_this_s & ctrl_diag_stopped[c] &
            ~ctrl_readout_busy[c] & (acc_creg_s == CREG_READOUT_CTRL);
        wire [CFG_W-1:0] cfg_s;
        wire [PAUSE_W-1:0] pause_s;
        wire [DIAG_N_W-1:0] diag_start_s;
        wire [STOP_AT_W-1:0] stop_at_s;
        wire [ROUT_W-1:0] readout_s;
        wire [CST_W-1:0] state_s;
        wire [CREG_COUNT-1:0] read_sel_s;
        reg [31:0] head_word_s;
        reg [31:0] map_word_s;
        reg [31:0] dstat_word_s;
        reg [31:0] rctrl_word_s;
        reg [31:0] cstat_word_s;
        wire [CFG_STORED_W-1:0] load_cfg_s =
            (load_set_s[CFG_STORED_W-1:0] & CFG_RESET[CFG_STORED_W-1:0]) |
            (load_clear_s[CFG_STORED_W-1:0] & ~CFG_RESET[CFG_STORED_W-1:0]);

        wm_regmap_field #(
            .WIDTH(CFG_STORED_W)
        ) u_cfg (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_ctrl_s & (acc_creg_s == CREG_CFG)),
            .d    (load_cfg_s),
            .q    (cfg_s[CFG_STORED_W-1:0])
        );

        // Store CFG.REPAIR only where the cluster has spares, elsewhere it reads 0
        if (CFG_STORED_W < CFG_W) begin : g_cfg_pad
          assign cfg_s[CFG_W-1:CFG_STORED_W] = {(CFG_W - CFG_STORED_W) {1'b0}};
        end

        wm_regmap_field #(
            .WIDTH(PAUSE_W)
        ) u_pause (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_ctrl_s & (acc_creg_s == CREG_PAUSE)),
            .d    (load_pause_s),
            .q    (pause_s)
        );

        wm_regmap_field #(
            .WIDTH(DIAG_N_W)
        ) u_diag_start (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_ctrl_s & (acc_creg_s == CREG_DIAG_START)),
            .d    (load_clear_s[DIAG_N_W-1:0]),
            .q    (diag_start_s)
        );

        wm_regmap_field #(
            .WIDTH(STOP_AT_W)
        ) u_stop_at (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_ctrl_s & (acc_creg_s == CREG_STOP_AT)),
            .d    (load_clear_s[STOP_AT_W-1:0]),
            .q    (stop_at_s)
        );

        wm_regmap_field #(
            .WIDTH(ROUT_W)
        ) u_readout (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_readout_s),
            .d    (load_clear_s[ROUT_W-1:0]),
            .q    (readout_s)
        );

        assign ctrl_cfg[c*CFG_W+:CFG_W] = cfg_s;
        assign ctrl_pause[c*PAUSE_W+:PAUSE_W] = pause_s;
        assign ctrl_diag_start[c*DIAG_N_W+:DIAG_N_W] = diag_start_s;
        assign ctrl_stop_at[c*STOP_AT_W+:STOP_AT_W] = stop_at_s;
        assign ctrl_readout_collar[c*ROUT_COLLAR_W+:ROUT_COLLAR_W] = readout_s[ROUT_WINDOW_LSB-1:ROUT_COLLAR_LSB];
        assign ctrl_readout_window[c*ROUT_WINDOW_W+:ROUT_WINDOW_W] = readout_s[ROUT_W-1:ROUT_WINDOW_LSB];
        assign ctrl_readout_go[c] = wr_readout_s & acc_wdata_s[ROUT_GO_BIT];
        assign ctrl_fifo_pop[c] = acc_read_s & acc_this_s & (acc_creg_s == CREG_DIAG_MAP) &
            ctrl_diag_head_valid[c];

        // Check start conditions of this controller
        wire [ALGO_W-1:0] algo_s = cfg_s[CFG_ALGO_LSB+:ALGO_W];
        wire              algo_invalid_s;

        // A ROM controller runs ROM read only, in fast-row order over a solid background
        if (SHAPE == SHAPE_R32) begin : g_rom_algo
          assign algo_invalid_s = (algo_s != ALGO_ROM_READ) |
              (cfg_s[CFG_ORDER_LSB+:ORDER_W] != ORDER_FAST_ROW) | (cfg_s[CFG_BG_LSB+:BG_W] != BG_SOLID);
          assign store_busy_s[c] = 1'b0;
        end else begin : g_ram_algo
          assign algo_invalid_s = algo_s[ALGO_STORE_BIT] ?
              (algo_s[ALGO_STORE_BIT-1:0] >= PROG_WORDS[4:0]) :
              ((algo_s[ALGO_STORE_BIT-1:0] >= NUM_BUILTIN[4:0]) | (algo_s == ALGO_ROM_READ));
          assign store_busy_s[c] = sched_busy[c] & algo_s[ALGO_STORE_BIT];
        end

        assign algo_bad_s[c] = (|cfg_run_sel[FIRST+:MEMS]) & algo_invalid_s;
        assign held_sel_s[c] = (|cfg_run_sel[FIRST+:MEMS]) & cl_hold[c];

        // Show admission while the scheduler holds the controller between batches
        assign state_s = (ctrl_state[c*CST_W+:CST_W] == CST_IDLE && sched_busy[c]) ?
            CST_ADMIT : ctrl_state[c*CST_W+:CST_W];

        // Assemble the words of the registers with several fields
        always @(*) begin
          head_word_s = 32'd0;
          head_word_s[STOP_AT_W-1:0] = ctrl_diag_head[c*STOP_AT_W+:STOP_AT_W];
          head_word_s[DIAG_VALID_BIT] = ctrl_diag_head_valid[c];

          map_word_s = 32'd0;
          map_word_s[MAX_MEMS-1:0]                    = ctrl_diag_map[c*MAX_MEMS+:MAX_MEMS] &
              {MAX_MEMS{ctrl_diag_head_valid[c]}};

          dstat_word_s = 32'd0;
          dstat_word_s[DSTAT_COUNT_LSB+:DIAG_COUNT_W] = ctrl_diag_count[c*DIAG_COUNT_W+:DIAG_COUNT_W];
          dstat_word_s[DSTAT_OVERFLOW_BIT] = ctrl_diag_overflow[c];
          dstat_word_s[DSTAT_STOPPED_BIT] = ctrl_diag_stopped[c];
          dstat_word_s[DSTAT_FILLED_BIT] = ctrl_diag_filled[c];
          dstat_word_s[DSTAT_DROPPED_LSB+:DROP_W] = ctrl_diag_dropped[c*DROP_W+:DROP_W];

          rctrl_word_s = 32'd0;
          rctrl_word_s[ROUT_W-1:0] = readout_s;
          rctrl_word_s[ROUT_GO_BIT] = ctrl_readout_busy[c];

          cstat_word_s = 32'd0;
          cstat_word_s[CSTAT_STATE_LSB+:CST_W] = state_s;
          cstat_word_s[CSTAT_ELEM_LSB+:ELEM_IDX_W] = ctrl_element[c*ELEM_IDX_W+:ELEM_IDX_W];
          cstat_word_s[CSTAT_BUSY_BIT] = sched_busy[c];
          cstat_word_s[CSTAT_WRAPPER_ABORT_BIT] = ctrl_wrapper_abort[c];
        end

        // Read controller registers
        // Each register select includes this controller's select, so the data bits need no
        // second gate before the words are ORed.
        assign read_sel_s = creg_read_s & {CREG_COUNT{acc_this_s}};
        assign ctrl_rdata_s[c*32+:32] =
            ({32{read_sel_s[CREG_CFG]}} & {{(32 - CFG_W) {1'b0}}, cfg_s}) |
            ({32{read_sel_s[CREG_PAUSE]}} & {{(32 - PAUSE_W) {1'b0}}, pause_s}) |
            ({32{read_sel_s[CREG_DIAG_START]}} & {{(32 - DIAG_N_W) {1'b0}}, diag_start_s}) |
            ({32{read_sel_s[CREG_STOP_AT]}} & {{(32 - STOP_AT_W) {1'b0}}, stop_at_s}) |
            ({32{read_sel_s[CREG_DIAG_HEAD]}} & head_word_s) |
            ({32{read_sel_s[CREG_DIAG_MAP]}} & map_word_s) |
            ({32{read_sel_s[CREG_DIAG_STATUS]}} & dstat_word_s) |
            ({32{read_sel_s[CREG_READOUT_CTRL]}} & rctrl_word_s) |
            ({32{read_sel_s[CREG_READOUT_DATA]}} & ctrl_readout_data[c*REG_DATA_W+:REG_DATA_W]) |
            ({32{read_sel_s[CREG_CTRL_STATUS]}} & cstat_word_s) |
            ({32{read_sel_s[CREG_REPAIR_STATUS]}} &
             {{(32 - RSTAT_W) {1'b0}}, ctrl_repair_status[c*RSTAT_W+:RSTAT_W]});
      end else begin : g_absent
        assign ctrl_rdata_s[c*32+:32] = 32'd0;
      end
    end
  endgenerate

  // Read global registers
  reg  [31:0] glob_rdata_s;
  wire [ 3:0] done_all_s = {{(4 - NC) {1'b0}}, sched_done};

  reg  [31:0] status_s;
  reg  [31:0] fuse_status_s;

  always @(*) begin
    fuse_status_s                                   = 32'd0;
    fuse_status_s[FSTAT_USED_LSB+:FUSE_USED_W]      = fstat_used;
    fuse_status_s[FSTAT_NO_ROOM_BIT+:FSTAT_FLAGS_W] = fstat_flags;
  end

  always @(*) begin
    status_s                          = 32'd0;
    status_s[STATUS_BUSY_LSB+:4]      = busy_all_s;
    status_s[STATUS_DONE_LSB+:4]      = done_all_s;
    status_s[STATUS_REPAIR_READY_BIT] = repair_ready;
    status_s[STATUS_FUSE_BUSY_BIT]    = fuse_busy;
    status_s[STATUS_ABORTED_BIT]      = sched_aborted;
  end

  // Read the run selection, weight and result words
  reg     [31:0] table_rdata_s;
  integer        word;

  always @(*) begin
    table_rdata_s = 32'd0;
    for (word = 0; word < NUM_WEIGHT_REGS; word = word + 1) begin
      table_rdata_s = table_rdata_s |
          ({32{sel_weight_s & table_word_s[word]}} & weight_all_s[word*32+:32]);
    end
    for (word = 0; word < NUM_RESULT_REGS; word = word + 1) begin
      table_rdata_s = table_rdata_s |
          ({32{sel_result_s & table_word_s[word]}} & result_all_s[word*32+:32]);
    end
    table_rdata_s = table_rdata_s | ({32{sel_run_sel_s & ~acc_glob_s[0]}} & run_sel_all_s[31:0]) |
        ({32{sel_run_sel_s & acc_glob_s[0]}} & run_sel_all_s[63:32]);
  end

  // The selects are exclusive, so the words are combined without priority
  always @(*) begin
    glob_rdata_s = ({32{sel_id_s}} & REG_ID_VALUE) | ({32{sel_build_s}} & BUILD_VALUE) |
        ({32{sel_status_s}} & status_s) |
        ({32{sel_run_err_s}} & {{(32 - RUN_ERR_W) {1'b0}}, run_err_q}) |
        ({32{sel_irq_status_s}} & {{(32 - IRQ_W) {1'b0}}, irq_status_q}) |
        ({32{sel_irq_enable_s}} & {{(32 - IRQ_W) {1'b0}}, irq_enable_s}) |
        ({32{sel_budget_s}} & {{(32 - BUDGET_W) {1'b0}}, cfg_budget}) |
        table_rdata_s |
        ({32{sel_prog_s}} & {{(32 - ELEM_W) {1'b0}}, ps_rdata}) |
        ({32{sel_fuse_status_s}} & fuse_status_s) |
        ({32{sel_repair_sel_s}} & {{(31 - RSEL_GO_BIT) {1'b0}}, rsel_busy,
            {(RSEL_GO_BIT - MEM_IDX_W) {1'b0}}, repair_sel_s}) |
        ({32{sel_repair_data_s}} & (acc_glob_s == REG_REPAIR_DATA1[5:0] ? repair_data[63:32] :
         repair_data[31:0])) |
        ift_rdata_s;
  end

  // Return read data, zero after a write
  // Every word is already zero unless its register is selected, so the words are ORed.
  wire [31:0] rd_word_s = glob_rdata_s | ctrl_rdata_s[0+:32] | ctrl_rdata_s[32+:32] |
      ctrl_rdata_s[64+:32] | ctrl_rdata_s[96+:32];
  assign rs_rdata = acc_read_s ? rd_word_s : 32'd0;

endmodule
