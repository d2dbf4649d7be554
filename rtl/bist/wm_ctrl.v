// March controller

module wm_ctrl (
    clk,
    rst_n,
    cfg_algo,
    cfg_order,
    cfg_bg,
    cfg_stop_on_fail,
    cfg_stop_at_en,
    cfg_pause_shift,
    cfg_pause,
    cfg_diag_start,
    cfg_stop_at,
    run_start,
    batch_start,
    batch_mask,
    abort,
    hold,
    batch_done,
    batch_fail,
    batch_early,
    list_stop,
    busy,
    state,
    element,
    wrapper_abort,
    fetch_req,
    fetch_addr,
    fetch_gnt,
    fetch_valid,
    fetch_data,
    sp_op,
    sp_addr,
    sp_x,
    sp_y,
    iosel,
    ret_fail,
    fifo_pop,
    diag_head,
    diag_head_valid,
    diag_map,
    diag_count,
    diag_overflow,
    diag_stopped,
    diag_filled,
    diag_dropped,
    overflow_evt,
    fail_evt,
    readout_go,
    readout_collar,
    readout_window,
    readout_busy,
    readout_data
);

  parameter integer SHAPE = 0;
  parameter integer NMEM = 1;
  parameter integer MAXS = 1;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"

  input clk;
  input rst_n;
  input [ALGO_W-1:0] cfg_algo;
  input [ORDER_W-1:0] cfg_order;
  input [BG_W-1:0] cfg_bg;
  input cfg_stop_on_fail;
  input cfg_stop_at_en;
  input [PAUSE_SHIFT_W-1:0] cfg_pause_shift;
  input [PAUSE_W-1:0] cfg_pause;
  input [DIAG_N_W-1:0] cfg_diag_start;
  input [STOP_AT_W-1:0] cfg_stop_at;
  input run_start;
  input batch_start;
  input [MAX_MEMS-1:0] batch_mask;
  input abort;
  input hold;
  output batch_done;
  output [MAX_MEMS-1:0] batch_fail;
  output batch_early;
  output list_stop;
  output busy;
  output [CST_W-1:0] state;
  output [ELEM_IDX_W-1:0] element;
  output wrapper_abort;
  output fetch_req;
  output [FETCH_ADDR_W-1:0] fetch_addr;
  input fetch_gnt;
  input fetch_valid;
  input [ELEM_W-1:0] fetch_data;
  output [OP_W-1:0] sp_op;
  output [MAX_AW-1:0] sp_addr;
  output sp_x;
  output sp_y;
  output [MAX_DW-1:0] iosel;
  input [MAX_MEMS-1:0] ret_fail;
  input fifo_pop;
  output [STOP_AT_W-1:0] diag_head;
  output diag_head_valid;
  output [MAX_MEMS-1:0] diag_map;
  output [DIAG_COUNT_W-1:0] diag_count;
  output diag_overflow;
  output diag_stopped;
  output diag_filled;
  output [DROP_W-1:0] diag_dropped;
  output overflow_evt;
  output fail_evt;
  input readout_go;
  input [ROUT_COLLAR_W-1:0] readout_collar;
  input [ROUT_WINDOW_W-1:0] readout_window;
  output readout_busy;
  output [REG_DATA_W-1:0] readout_data;

  localparam integer AW = wm_shape_aw(SHAPE);
  localparam integer DW = wm_shape_dw(SHAPE);

  // Narrow the collar vectors to the cluster
  reg [NMEM-1:0] ctrl_batch_mask;
  reg [NMEM-1:0] ctrl_ret_fail;

  always @(*) begin
    ctrl_batch_mask = batch_mask[NMEM-1:0];
    ctrl_ret_fail   = ret_fail[NMEM-1:0];
  end

  generate
    if (NMEM < MAX_MEMS) begin : g_narrow
      wire ctrl_unused_bits = |{batch_mask[MAX_MEMS-1:NMEM], ret_fail[MAX_MEMS-1:NMEM]};
    end
  endgenerate

  // March engine
  wire            eng_fill_stop;
  wire [     1:0] eng_op;
  wire [  AW-1:0] eng_addr;
  wire            eng_busy;
  wire [     4:0] eng_elem;
  wire [     2:0] eng_last_op;
  wire            eng_down;
  wire            eng_stopped;
  wire            eng_done;
  wire [NMEM-1:0] eng_mask;

  wm_march_engine #(
      .SHAPE(SHAPE),
      .NMEM (NMEM),
      .MAXS (MAXS),
      .AW   (AW)
  ) u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_algo       (cfg_algo),
      .cfg_order      (cfg_order),
      .cfg_bg         (cfg_bg),
      .cfg_stop_at_en (cfg_stop_at_en),
      .cfg_pause_shift(cfg_pause_shift),
      .cfg_pause      (cfg_pause),
      .cfg_stop_at    (cfg_stop_at),
      .batch_start    (batch_start),
      .batch_mask     (ctrl_batch_mask),
      .eng_stop_req   (abort | hold),
      .eng_fill_stop  (eng_fill_stop),
      .fetch_req      (fetch_req),
      .fetch_addr     (fetch_addr),
      .fetch_gnt      (fetch_gnt),
      .fetch_valid    (fetch_valid),
      .fetch_data     (fetch_data),
      .eng_op         (eng_op),
      .eng_addr       (eng_addr),
      .eng_x          (sp_x),
      .eng_y          (sp_y),
      .eng_busy       (eng_busy),
      .eng_status     (state),
      .eng_elem       (eng_elem),
      .eng_last_op    (eng_last_op),
      .eng_down       (eng_down),
      .eng_stopped    (eng_stopped),
      .eng_done       (eng_done),
      .eng_early      (batch_early),
      .eng_list_stop  (list_stop),
      .eng_mask       (eng_mask)
  );

  // Lagging counters
  wire [     4:0] lag_elem;
  wire [     2:0] lag_op;
  wire [  AW-1:0] lag_addr;
  wire [NMEM-1:0] lag_fail_map;

  wm_lag #(
      .SHAPE(SHAPE),
      .NMEM (NMEM),
      .MAXS (MAXS),
      .AW   (AW)
  ) u_lag (
      .clk         (clk),
      .rst_n       (rst_n),
      .batch_start (batch_start),
      .cfg_order   (cfg_order),
      .eng_op      (eng_op),
      .eng_elem    (eng_elem),
      .eng_last_op (eng_last_op),
      .eng_down    (eng_down),
      .eng_mask    (eng_mask),
      .ret_fail    (ctrl_ret_fail),
      .lag_elem    (lag_elem),
      .lag_op      (lag_op),
      .lag_addr    (lag_addr),
      .lag_fail_map(lag_fail_map)
  );

  // Diagnosis
  wm_diag #(
      .DW  (DW),
      .NMEM(NMEM),
      .MAXS(MAXS),
      .AW  (AW)
  ) u_diag (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .batch_start     (batch_start),
      .cfg_stop_on_fail(cfg_stop_on_fail),
      .cfg_diag_start  (cfg_diag_start),
      .lag_elem        (lag_elem),
      .lag_op          (lag_op),
      .lag_addr        (lag_addr),
      .lag_fail_map    (lag_fail_map),
      .ret_fail        (ctrl_ret_fail),
      .eng_stopped     (eng_stopped),
      .diag_fill_stop  (eng_fill_stop),
      .fifo_pop        (fifo_pop),
      .diag_head       (diag_head),
      .diag_head_valid (diag_head_valid),
      .diag_map        (diag_map),
      .diag_count      (diag_count),
      .diag_overflow   (diag_overflow),
      .diag_filled     (diag_filled),
      .diag_dropped    (diag_dropped),
      .overflow_evt    (overflow_evt),
      .readout_go      (readout_go),
      .readout_collar  (readout_collar),
      .readout_window  (readout_window),
      .readout_busy    (readout_busy),
      .readout_data    (readout_data),
      .iosel           (iosel)
  );

  // Accumulate the per-memory result
  reg [NMEM-1:0] ctrl_fail_q;
  reg            ctrl_stopped_q;
  reg            ctrl_wrapper_abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_fail_q          <= {NMEM{1'b0}};
      ctrl_stopped_q       <= 1'b0;
      ctrl_wrapper_abort_q <= 1'b0;
    end else begin
      if (batch_start && !eng_busy) ctrl_fail_q <= {NMEM{1'b0}};
      else ctrl_fail_q <= ctrl_fail_q | lag_fail_map;

      if (run_start) ctrl_stopped_q <= 1'b0;
      else if (eng_stopped) ctrl_stopped_q <= 1'b1;

      if (run_start) ctrl_wrapper_abort_q <= 1'b0;
      else if (hold && (eng_busy || abort)) ctrl_wrapper_abort_q <= 1'b1;
    end
  end

  reg [MAX_MEMS-1:0] ctrl_fail_ext;

  always @(*) begin
    ctrl_fail_ext           = {MAX_MEMS{1'b0}};
    ctrl_fail_ext[NMEM-1:0] = ctrl_fail_q;
  end

  // Drive the spine and status
  reg [MAX_AW-1:0] ctrl_addr_ext;

  always @(*) begin
    ctrl_addr_ext         = {MAX_AW{1'b0}};
    ctrl_addr_ext[AW-1:0] = eng_addr;
  end

  assign sp_op         = eng_op;
  assign sp_addr       = ctrl_addr_ext;
  assign batch_done    = eng_done;
  assign batch_fail    = ctrl_fail_ext;
  assign busy          = eng_busy;
  assign element       = eng_elem;
  assign wrapper_abort = ctrl_wrapper_abort_q;
  assign diag_stopped  = ctrl_stopped_q;
  assign fail_evt      = eng_done & |ctrl_fail_q;

endmodule
