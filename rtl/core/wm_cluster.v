// Memory cluster

module wm_cluster (
    clk,
    rst_n,
    arst_n,
    tck,
    trst_n,
    wsp_wrstn,
    wr_selectwir,
    wr_shiftwr,
    wr_capturewr,
    wr_updatewr,
    wr_transferdr,
    wr_wsi,
    wr_wso,
    rq_valid,
    rq_write,
    rq_addr,
    rq_wdata,
    rq_grant,
    rs_rdata,
    rs_err,
    cl_hold,
    run_start,
    ctrl_cfg,
    ctrl_pause,
    ctrl_diag_start,
    ctrl_stop_at,
    ctrl_fifo_pop,
    ctrl_readout_go,
    ctrl_readout_collar,
    ctrl_readout_window,
    ctrl_batch_start,
    ctrl_batch_mask,
    ctrl_abort,
    ctrl_busy,
    ctrl_batch_done,
    ctrl_batch_checked,
    ctrl_batch_fail,
    ctrl_batch_early,
    ctrl_list_stop,
    ctrl_state,
    ctrl_element,
    ctrl_wrapper_abort,
    ctrl_diag_head,
    ctrl_diag_head_valid,
    ctrl_diag_map,
    ctrl_diag_count,
    ctrl_diag_overflow,
    ctrl_diag_stopped,
    ctrl_diag_filled,
    ctrl_diag_dropped,
    ctrl_overflow_evt,
    ctrl_fail_evt,
    ctrl_readout_busy,
    ctrl_readout_data,
    ctrl_repair_report,
    ctrl_repair_status,
    fetch_req,
    fetch_addr,
    fetch_gnt,
    fetch_valid,
    fetch_data,
    fuse_load,
    fuse_iso,
    fuse_pending,
    fc_ch_req,
    fc_ch_write,
    fc_ch_mem,
    fc_ch_wdata,
    fc_ch_ack,
    fc_ch_rdata,
    test_active,
    ift_keep_iso,
    ift_launch,
    ift_mem,
    ift_stop,
    ift_ret_valid,
    ift_ret_elem,
    ift_ret_parity,
    ift_ret_bit0,
    ift_dirty,
    ift_end,
    ift_early,
    ift_held,
    ift_rom_fail,
    func_in,
    func_out,
    macro_out,
    macro_in,
    repair_out
);

  parameter integer SHAPE = 0;
  parameter integer NMEM = 1;
  parameter [31:0] STAGES = 32'h0;
  parameter integer FULL = 1;
  parameter [NMEM*32-1:0] SIGNATURES = {NMEM{32'h0}};
  parameter integer INFIELD = 0;

  // Have Verilator inline this module into the core. Kept apart, two clusters with the
  // same parameters make its lint report the include-file functions of the units below as
  // hidden declarations.
  /* verilator inline_module */

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"
  `include "wm_cluster.vh"
  `include "wm_repair.vh"

  localparam integer MAXS = wm_cl_field_max_stage(STAGES, NMEM);
  localparam integer AW = wm_shape_aw(SHAPE);
  localparam integer DW = wm_shape_dw(SHAPE);
  localparam integer PPM = wm_shape_ports(SHAPE);
  localparam integer NPORT = NMEM * PPM;
  localparam integer WORD_W = OP_W + AW + 2;
  localparam integer REPAIR = (FULL != 0 && wm_shape_repairable(SHAPE) != 0) ? 1 : 0;
  localparam integer FUNC_IN_W = wm_cl_func_in_w(SHAPE);
  localparam integer FUNC_OUT_W = wm_cl_func_out_w(SHAPE);
  localparam integer MACRO_OUT_W = wm_cl_macro_out_w(SHAPE);
  localparam integer REPAIR_W = wm_cl_repair_w(SHAPE);
  localparam integer TRANSPARENT = (INFIELD != 0 && SHAPE != SHAPE_R32) ? 1 : 0;

  // Wrapper hold modes
  localparam integer HOLD_SAFE = 0;
  localparam integer HOLD_CLAMP = 1;
  localparam integer HOLD_INTEST = 2;
  localparam integer HOLD_W = 3;

  // Clocks and resets
  input clk;
  input rst_n;
  input arst_n;
  input tck;
  input trst_n;
  input wsp_wrstn;

  // Wrapper serial port
  input wr_selectwir;
  input wr_shiftwr;
  input wr_capturewr;
  input wr_updatewr;
  input wr_transferdr;
  input wr_wsi;
  output wr_wso;

  // Register request lane
  output rq_valid;
  output rq_write;
  output [REG_ADDR_W-1:0] rq_addr;
  output [REG_DATA_W-1:0] rq_wdata;
  input rq_grant;
  input [REG_DATA_W-1:0] rs_rdata;
  input rs_err;

  // Controller configuration and status
  output cl_hold;
  input run_start;
  input [CFG_W-1:0] ctrl_cfg;
  input [PAUSE_W-1:0] ctrl_pause;
  input [DIAG_N_W-1:0] ctrl_diag_start;
  input [STOP_AT_W-1:0] ctrl_stop_at;
  input ctrl_fifo_pop;
  input ctrl_readout_go;
  input [ROUT_COLLAR_W-1:0] ctrl_readout_collar;
  input [ROUT_WINDOW_W-1:0] ctrl_readout_window;
  input ctrl_batch_start;
  input [MAX_MEMS-1:0] ctrl_batch_mask;
  input ctrl_abort;
  output ctrl_busy;
  output ctrl_batch_done;
  output ctrl_batch_checked;
  output [MAX_MEMS-1:0] ctrl_batch_fail;
  output ctrl_batch_early;
  output ctrl_list_stop;
  output [CST_W-1:0] ctrl_state;
  output [ELEM_IDX_W-1:0] ctrl_element;
  output ctrl_wrapper_abort;
  output [STOP_AT_W-1:0] ctrl_diag_head;
  output ctrl_diag_head_valid;
  output [MAX_MEMS-1:0] ctrl_diag_map;
  output [DIAG_COUNT_W-1:0] ctrl_diag_count;
  output ctrl_diag_overflow;
  output ctrl_diag_stopped;
  output ctrl_diag_filled;
  output [DROP_W-1:0] ctrl_diag_dropped;
  output ctrl_overflow_evt;
  output ctrl_fail_evt;
  output ctrl_readout_busy;
  output [REG_DATA_W-1:0] ctrl_readout_data;
  output ctrl_repair_report;
  output [RSTAT_W-1:0] ctrl_repair_status;

  // Program store fetch
  output fetch_req;
  output [FETCH_ADDR_W-1:0] fetch_addr;
  input fetch_gnt;
  input fetch_valid;
  input [ELEM_W-1:0] fetch_data;

  // Fuse controller and repair chain
  input fuse_load;
  input [NMEM-1:0] fuse_iso;
  output [NMEM-1:0] fuse_pending;
  input fc_ch_req;
  input fc_ch_write;
  input [CMD_IDX_W-1:0] fc_ch_mem;
  input [SEG_MAX_W-1:0] fc_ch_wdata;
  output fc_ch_ack;
  output [SEG_MAX_W-1:0] fc_ch_rdata;

  // Memory ports
  output [NMEM-1:0] test_active;
  input [NMEM-1:0] ift_keep_iso;

  // In-field batch of the controller
  input ift_launch;
  input [CMD_IDX_W-1:0] ift_mem;
  input ift_stop;
  output ift_ret_valid;
  output [ELEM_IDX_W-1:0] ift_ret_elem;
  output ift_ret_parity;
  output ift_ret_bit0;
  output ift_dirty;
  output ift_end;
  output ift_early;
  output ift_held;
  output ift_rom_fail;
  input [NMEM*FUNC_IN_W-1:0] func_in;
  output [NMEM*FUNC_OUT_W-1:0] func_out;
  output [NMEM*MACRO_OUT_W-1:0] macro_out;
  input [NMEM*DW-1:0] macro_in;
  output [NMEM*REPAIR_W-1:0] repair_out;

  genvar m;

  wire                       wrst_n = wsp_wrstn & trst_n;
  wire                       wr_clamp;
  wire                       wr_intest;
  wire                       wr_hold;
  wire [          NPORT-1:0] wr_upd;
  wire [  INTEST_DATA_W-1:0] wr_intest_data;
  wire [INTEST_COLLAR_W-1:0] wr_intest_collar;
  wire                       wr_intest_select;
  wire                       wr_intest_capture;
  wire [  INTEST_DATA_W-1:0] wr_intest_resp;
  wire                       wr_req;
  wire                       wr_write;
  wire [     REG_ADDR_W-1:0] wr_addr;
  wire [     REG_DATA_W-1:0] wr_wdata;
  wire                       wr_ack;
  wire [     REG_DATA_W-1:0] wr_rdata;
  wire                       wr_err;
  wire [         HOLD_W-1:0] hold_modes_d;
  reg  [         HOLD_W-1:0] hold_modes_q;
  wire [                1:0] mode_sync;
  wire [          NPORT-1:0] clamp_upd;
  wire [           NMEM-1:0] seg_iso;
  wire [           NMEM-1:0] keep_iso;

  // Wrapper
  wm_wrapper #(
      .SHAPE(SHAPE),
      .NMEM (NMEM)
  ) u_wrapper (
      .tck              (tck),
      .wrst_n           (wrst_n),
      .selectwir        (wr_selectwir),
      .shiftwr          (wr_shiftwr),
      .capturewr        (wr_capturewr),
      .updatewr         (wr_updatewr),
      .transferdr       (wr_transferdr),
      .wsi              (wr_wsi),
      .wso              (wr_wso),
      .wr_clamp         (wr_clamp),
      .wr_intest        (wr_intest),
      .wr_hold          (wr_hold),
      .wr_upd           (wr_upd),
      .wr_intest_data   (wr_intest_data),
      .wr_intest_collar (wr_intest_collar),
      .wr_intest_select (wr_intest_select),
      .wr_intest_capture(wr_intest_capture),
      .wr_intest_resp   (wr_intest_resp),
      .core_rst_n       (arst_n),
      .wr_req           (wr_req),
      .wr_write         (wr_write),
      .wr_addr          (wr_addr),
      .wr_wdata         (wr_wdata),
      .wr_ack           (wr_ack),
      .wr_rdata         (wr_rdata),
      .wr_err           (wr_err)
  );

  // Register crossing
  wm_reg_xing u_reg_xing (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_async  (wr_req),
      .write_async(wr_write),
      .addr_async (wr_addr),
      .wdata_async(wr_wdata),
      .ack        (wr_ack),
      .rdata      (wr_rdata),
      .err        (wr_err),
      .rq_valid   (rq_valid),
      .rq_write   (rq_write),
      .rq_addr    (rq_addr),
      .rq_wdata   (rq_wdata),
      .rq_grant   (rq_grant),
      .rs_rdata   (rs_rdata),
      .rs_err     (rs_err)
  );

  // Synchronize hold modes and clamp bits
  wm_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_mode_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({wr_intest, wr_clamp}),
      .q    (mode_sync)
  );

  // Isolate from the hold alone and let the mode bits choose the enables, so a change
  // between two holding modes never opens the memories for a cycle.
  assign hold_modes_d[HOLD_SAFE]   = cl_hold & ~|mode_sync;
  assign hold_modes_d[HOLD_CLAMP]  = cl_hold & mode_sync[0];
  assign hold_modes_d[HOLD_INTEST] = cl_hold & mode_sync[1];

  // Register the modes once for the collars
  // Every collar of the cluster loads these flops, so no synchronizer flop or decode drives
  // the collars' mode nets. The controller takes the synchronized hold a cycle earlier.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_modes_q <= {HOLD_W{1'b0}};
    end else begin
      hold_modes_q <= hold_modes_d;
    end
  end

  // The update values act only under a synchronized clamp, so they need no reset
  wm_sync2 #(
      .WIDTH    (NPORT),
      .HAS_RESET(0)
  ) u_upd_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (wr_upd),
      .q    (clamp_upd)
  );

  // The hold has a synchronizer of its own, so it stays high through a change between two
  // holding modes, and the register path does not load the collars' mode nets.
  wm_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_hold_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (wr_hold),
      .q    (cl_hold)
  );

  // Chain access of the controller
  wire                   ctrl_ch_req;
  wire                   ctrl_ch_write;
  wire [  CMD_IDX_W-1:0] ctrl_ch_mem;
  wire [  SEG_MAX_W-1:0] ctrl_ch_wdata;
  wire                   ctrl_ch_ack;
  wire [  SEG_MAX_W-1:0] ctrl_ch_rdata;

  // Controller
  wire [       OP_W-1:0] sp_op;
  wire [     MAX_AW-1:0] sp_addr;
  wire                   sp_x;
  wire                   sp_y;
  wire [     MAX_DW-1:0] iosel;
  wire [     MAX_DW-1:0] iosel_n = ~iosel;
  wire [   MAX_MEMS-1:0] ret_fail;
  wire [       NMEM-1:0] spine_ret_fail;
  wire [   MAX_MEMS-1:0] ret_bit0;
  wire [       NMEM-1:0] spine_ret_bit0;
  wire [       NMEM-1:0] col_bit0;
  wire [NMEM*WORD_W-1:0] tap_word;
  wire [NMEM*(AW+2)-1:0] held_word;
  wire [       NMEM-1:0] col_fail;
  wire                   an_clear;
  wire                   an_reload;
  wire [  SEG_MAX_W-1:0] an_seg;
  wire                   an_second;
  wire [ MAX_GROUPS-1:0] an_tmap_groups;
  wire                   an_has_unused;
  wire                   an_second_ok;
  wire [   SEG_WR_W-1:0] an_wr_kind;
  wire [  SEG_MAX_W-1:0] an_wdata;
  wire                   an_spare_pass;
  wire                   an_cell_valid;
  wire [  MAX_ROW_W-1:0] an_cell_row;
  wire [   IO_IDX_W-1:0] an_cell_io;
  wire                   an_overflow;
  wire                   an_empty;
  wire                   an_bira_start;
  wire                   an_bira_busy;
  wire                   an_bira_done;
  wire                   an_bira_ok;
  wire [ MAX_SPARES-1:0] an_new_mask;
  wire [ MAX_SPARES-1:0] an_bad_mask;
  wire [ MAX_SPARES-1:0] an_super_mask;

  wm_ctrl #(
      .SHAPE  (SHAPE),
      .NMEM   (NMEM),
      .MAXS   (MAXS),
      .REPAIR (REPAIR),
      .INFIELD(INFIELD)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_algo        (ctrl_cfg[CFG_ALGO_LSB+:ALGO_W]),
      .cfg_order       (ctrl_cfg[CFG_ORDER_LSB+:ORDER_W]),
      .cfg_bg          (ctrl_cfg[CFG_BG_LSB+:BG_W]),
      .cfg_stop_on_fail(ctrl_cfg[CFG_STOP_ON_FAIL_BIT]),
      .cfg_stop_at_en  (ctrl_cfg[CFG_STOP_AT_EN_BIT]),
      .cfg_pause_shift (ctrl_cfg[CFG_PAUSE_SHIFT_LSB+:PAUSE_SHIFT_W]),
      .cfg_pause       (ctrl_pause),
      .cfg_diag_start  (ctrl_diag_start),
      .cfg_stop_at     (ctrl_stop_at),
      .cfg_repair      (ctrl_cfg[CFG_REPAIR_BIT]),
      .run_start       (run_start),
      .batch_start     (ctrl_batch_start),
      .batch_mask      (ctrl_batch_mask),
      .abort           (ctrl_abort),
      .hold            (cl_hold),
      .batch_done      (ctrl_batch_done),
      .batch_checked   (ctrl_batch_checked),
      .batch_fail      (ctrl_batch_fail),
      .batch_early     (ctrl_batch_early),
      .list_stop       (ctrl_list_stop),
      .busy            (ctrl_busy),
      .state           (ctrl_state),
      .element         (ctrl_element),
      .wrapper_abort   (ctrl_wrapper_abort),
      .fetch_req       (fetch_req),
      .fetch_addr      (fetch_addr),
      .fetch_gnt       (fetch_gnt),
      .fetch_valid     (fetch_valid),
      .fetch_data      (fetch_data),
      .sp_op           (sp_op),
      .sp_addr         (sp_addr),
      .sp_x            (sp_x),
      .sp_y            (sp_y),
      .iosel           (iosel),
      .ret_fail        (ret_fail),
      .ret_bit0        (ret_bit0),
      .fifo_pop        (ctrl_fifo_pop),
      .diag_head       (ctrl_diag_head),
      .diag_head_valid (ctrl_diag_head_valid),
      .diag_map        (ctrl_diag_map),
      .diag_count      (ctrl_diag_count),
      .diag_overflow   (ctrl_diag_overflow),
      .diag_stopped    (ctrl_diag_stopped),
      .diag_filled     (ctrl_diag_filled),
      .diag_dropped    (ctrl_diag_dropped),
      .overflow_evt    (ctrl_overflow_evt),
      .fail_evt        (ctrl_fail_evt),
      .readout_go      (ctrl_readout_go),
      .readout_collar  (ctrl_readout_collar),
      .readout_window  (ctrl_readout_window),
      .readout_busy    (ctrl_readout_busy),
      .readout_data    (ctrl_readout_data),
      .an_clear        (an_clear),
      .an_reload       (an_reload),
      .an_seg          (an_seg),
      .an_second       (an_second),
      .an_tmap_groups  (an_tmap_groups),
      .an_has_unused   (an_has_unused),
      .an_second_ok    (an_second_ok),
      .an_wr_kind      (an_wr_kind),
      .an_wdata        (an_wdata),
      .an_spare_pass   (an_spare_pass),
      .an_cell_valid   (an_cell_valid),
      .an_cell_row     (an_cell_row),
      .an_cell_io      (an_cell_io),
      .an_overflow     (an_overflow),
      .an_empty        (an_empty),
      .an_bira_start   (an_bira_start),
      .an_bira_busy    (an_bira_busy),
      .an_bira_done    (an_bira_done),
      .an_bira_ok      (an_bira_ok),
      .an_new_mask     (an_new_mask),
      .an_bad_mask     (an_bad_mask),
      .an_super_mask   (an_super_mask),
      .ch_req          (ctrl_ch_req),
      .ch_write        (ctrl_ch_write),
      .ch_mem          (ctrl_ch_mem),
      .ch_wdata        (ctrl_ch_wdata),
      .ch_ack          (ctrl_ch_ack),
      .ch_rdata        (ctrl_ch_rdata),
      .repair_report   (ctrl_repair_report),
      .repair_status   (ctrl_repair_status),
      .ift_launch      (ift_launch),
      .ift_mem         (ift_mem),
      .ift_stop        (ift_stop),
      .ift_ret_valid   (ift_ret_valid),
      .ift_ret_elem    (ift_ret_elem),
      .ift_ret_parity  (ift_ret_parity),
      .ift_ret_bit0    (ift_ret_bit0),
      .ift_dirty       (ift_dirty),
      .ift_end         (ift_end),
      .ift_early       (ift_early),
      .ift_held        (ift_held),
      .ift_rom_fail    (ift_rom_fail)
  );

  generate
    // Fail CAM and redundancy analysis beside the controller
    if (REPAIR != 0) begin : g_an
      wm_repair_an #(
          .SHAPE(SHAPE)
      ) u_an (
          .clk           (clk),
          .rst_n         (rst_n),
          .an_clear      (an_clear),
          .an_reload     (an_reload),
          .an_seg        (an_seg),
          .an_second     (an_second),
          .an_tmap_groups(an_tmap_groups),
          .an_has_unused (an_has_unused),
          .an_second_ok  (an_second_ok),
          .an_wr_kind    (an_wr_kind),
          .an_wdata      (an_wdata),
          .an_spare_pass (an_spare_pass),
          .an_cell_valid (an_cell_valid),
          .an_cell_row   (an_cell_row),
          .an_cell_io    (an_cell_io),
          .an_overflow   (an_overflow),
          .an_empty      (an_empty),
          .an_bira_start (an_bira_start),
          .an_bira_busy  (an_bira_busy),
          .an_bira_done  (an_bira_done),
          .an_bira_ok    (an_bira_ok),
          .an_new_mask   (an_new_mask),
          .an_bad_mask   (an_bad_mask),
          .an_super_mask (an_super_mask)
      );
    end else begin : g_no_an
      wire an_unused = |{an_clear, an_reload, an_seg, an_second, an_wr_kind, an_spare_pass, an_cell_valid, an_cell_row,
        an_cell_io, an_bira_start};

      assign an_tmap_groups = {MAX_GROUPS{1'b0}};
      assign an_has_unused  = 1'b0;
      assign an_second_ok   = 1'b0;
      assign an_wdata       = {SEG_MAX_W{1'b0}};
      assign an_overflow    = 1'b0;
      assign an_empty       = 1'b0;
      assign an_bira_busy   = 1'b0;
      assign an_bira_done   = 1'b0;
      assign an_bira_ok     = 1'b0;
      assign an_new_mask    = {MAX_SPARES{1'b0}};
      assign an_bad_mask    = {MAX_SPARES{1'b0}};
      assign an_super_mask  = {MAX_SPARES{1'b0}};
    end

    if (NMEM < MAX_MEMS) begin : g_ret_pad
      assign ret_fail = {{(MAX_MEMS - NMEM) {1'b0}}, spine_ret_fail};
      assign ret_bit0 = {{(MAX_MEMS - NMEM) {1'b0}}, spine_ret_bit0};
    end else begin : g_ret_full
      assign ret_fail = spine_ret_fail;
      assign ret_bit0 = spine_ret_bit0;
    end

    // Register the in-field keep-isolated signals once per memory for the collars, as the
    // fuse access's isolation is
    if (TRANSPARENT != 0) begin : g_keep
      reg [NMEM-1:0] keep_iso_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          keep_iso_q <= {NMEM{1'b0}};
        end else begin
          keep_iso_q <= ift_keep_iso;
        end
      end

      assign keep_iso = keep_iso_q;
    end else begin : g_no_keep
      wire [NMEM-1:0] keep_unused = ift_keep_iso;

      assign keep_iso = {NMEM{1'b0}};
    end

    // Drop issue bits the shape does not use
    if (DW < MAX_DW) begin : g_iosel_pad
      wire [MAX_DW-DW-1:0] iosel_unused = iosel[MAX_DW-1:DW] & iosel_n[MAX_DW-1:DW];
    end

    if (AW < MAX_AW) begin : g_addr_pad
      wire [MAX_AW-AW-1:0] addr_unused = sp_addr[MAX_AW-1:AW];
    end

    // Spine
    wm_spine #(
        .NMEM   (NMEM),
        .AW     (AW),
        .STAGES (STAGES),
        .INFIELD(TRANSPARENT)
    ) u_spine (
        .clk      (clk),
        .rst_n    (rst_n),
        .sp_op    (sp_op),
        .sp_addr  (sp_addr[AW-1:0]),
        .sp_x     (sp_x),
        .sp_y     (sp_y),
        .tap_word (tap_word),
        .held_word(held_word),
        .col_fail (col_fail),
        .ret_fail (spine_ret_fail),
        .col_bit0 (col_bit0),
        .ret_bit0 (spine_ret_bit0)
    );

    // Collars of the cluster's shape
    if (SHAPE == SHAPE_S72) begin : g_s72
      wire    [              NMEM-1:0] f72_me;
      wire    [              NMEM-1:0] f72_we;
      wire    [       NMEM*S72_AW-1:0] f72_addr;
      wire    [      NMEM*S72_FDW-1:0] f72_wdata;
      wire    [      NMEM*S72_FDW-1:0] f72_rdata;
      wire    [              NMEM-1:0] f72_sec;
      wire    [              NMEM-1:0] f72_ded;
      wire    [              NMEM-1:0] m72_me;
      wire    [              NMEM-1:0] m72_cken;
      wire    [              NMEM-1:0] m72_we;
      wire    [       NMEM*S72_AW-1:0] m72_addr;
      wire    [       NMEM*S72_DW-1:0] m72_din;
      wire    [       NMEM*S72_DW-1:0] m72_dout;
      wire    [NMEM*INTEST_DATA_W-1:0] intest_resp;
      reg     [     INTEST_DATA_W-1:0] intest_or;
      integer                          k;

      // Unpack the port bundles
      assign {f72_wdata, f72_addr, f72_we, f72_me} = func_in;
      assign func_out                              = {f72_ded, f72_sec, f72_rdata};
      assign macro_out                             = {m72_din, m72_addr, m72_we, m72_cken, m72_me};
      assign m72_dout                              = macro_in;

      for (m = 0; m < NMEM; m = m + 1) begin : g_mem
        wire intest_pick = wr_intest_collar == m;

        wm_collar_s72 #(
            .INFIELD(TRANSPARENT)
        ) u_collar (
            .clk          (clk),
            .rst_n        (rst_n),
            .sp_word      (tap_word[m*WORD_W+:WORD_W]),
            .sp_held      (held_word[m*(AW+2)+:AW+2]),
            .col_index    (m[CMD_IDX_W-1:0]),
            .iosel        (iosel[DW-1:0]),
            .iosel_n      (iosel_n[DW-1:0]),
            .hold_safe    (hold_modes_q[HOLD_SAFE]),
            .hold_clamp   (hold_modes_q[HOLD_CLAMP]),
            .hold_intest  (hold_modes_q[HOLD_INTEST]),
            .clamp_en     (clamp_upd[m*PPM+:PPM]),
            .seg_iso      (seg_iso[m]),
            .keep_iso     (keep_iso[m]),
            .col_fail     (col_fail[m]),
            .col_bit0     (col_bit0[m]),
            .test_active  (test_active[m]),
            .f_me         (f72_me[m]),
            .f_we         (f72_we[m]),
            .f_addr       (f72_addr[m*S72_AW+:S72_AW]),
            .f_wdata      (f72_wdata[m*S72_FDW+:S72_FDW]),
            .f_rdata      (f72_rdata[m*S72_FDW+:S72_FDW]),
            .f_flags      ({f72_ded[m], f72_sec[m]}),
            .m_ctrl       ({m72_we[m], m72_cken[m], m72_me[m]}),
            .m_addr       (m72_addr[m*S72_AW+:S72_AW]),
            .m_din        (m72_din[m*S72_DW+:S72_DW]),
            .m_dout       (m72_dout[m*S72_DW+:S72_DW]),
            .intest_pick  (intest_pick),
            .intest_data  (wr_intest_data),
            .intest_sel   (wr_intest_capture & intest_pick),
            .intest_select(wr_intest_select),
            .intest_resp  (intest_resp[m*INTEST_DATA_W+:INTEST_DATA_W])
        );
      end

      // Combine INTEST responses, each collar gates its own, and add the encoder's data bits
      always @(*) begin
        intest_or = {
          {(INTEST_DATA_W - S72_FDW) {1'b0}},
          wr_intest_data[S72_FDW-1:0] &
            {S72_FDW{hold_modes_q[HOLD_INTEST] && wr_intest_capture && !wr_intest_select}}
        };
        for (k = 0; k < NMEM; k = k + 1)
        intest_or = intest_or | intest_resp[k*INTEST_DATA_W+:INTEST_DATA_W];
      end

      assign wr_intest_resp = intest_or;
    end else begin : g_no_intest
      wire [INTEST_DATA_W+INTEST_COLLAR_W+1:0] intest_unused = {
        wr_intest_data, wr_intest_collar, wr_intest_select, wr_intest_capture
      };
      assign wr_intest_resp = {INTEST_DATA_W{1'b0}};
    end

    if (SHAPE == SHAPE_T128) begin : g_t128
      wire [        NMEM-1:0] f128_re;
      wire [NMEM*T128_AW-1:0] f128_raddr;
      wire [NMEM*T128_DW-1:0] f128_rdata;
      wire [        NMEM-1:0] f128_we;
      wire [NMEM*T128_AW-1:0] f128_waddr;
      wire [NMEM*T128_DW-1:0] f128_wdata;
      wire [        NMEM-1:0] m128_re;
      wire [        NMEM-1:0] m128_rcken;
      wire [NMEM*T128_AW-1:0] m128_raddr;
      wire [NMEM*T128_DW-1:0] m128_dout;
      wire [        NMEM-1:0] m128_we;
      wire [        NMEM-1:0] m128_wcken;
      wire [NMEM*T128_AW-1:0] m128_waddr;
      wire [NMEM*T128_DW-1:0] m128_din;

      // Unpack the port bundles
      assign {f128_wdata, f128_waddr, f128_we, f128_raddr, f128_re} = func_in;
      assign func_out = f128_rdata;
      assign macro_out = {
        m128_din, m128_waddr, m128_wcken, m128_we, m128_raddr, m128_rcken, m128_re
      };
      assign m128_dout = macro_in;

      for (m = 0; m < NMEM; m = m + 1) begin : g_mem
        wm_collar_t128 #(
            .INFIELD(TRANSPARENT)
        ) u_collar (
            .clk        (clk),
            .rst_n      (rst_n),
            .sp_word    (tap_word[m*WORD_W+:WORD_W]),
            .sp_held    (held_word[m*(AW+2)+:AW+2]),
            .col_index  (m[CMD_IDX_W-1:0]),
            .iosel      (iosel[DW-1:0]),
            .iosel_n    (iosel_n[DW-1:0]),
            .hold_safe  (hold_modes_q[HOLD_SAFE]),
            .hold_clamp (hold_modes_q[HOLD_CLAMP]),
            .hold_intest(hold_modes_q[HOLD_INTEST]),
            .clamp_en   (clamp_upd[m*PPM+:PPM]),
            .seg_iso    (seg_iso[m]),
            .keep_iso   (keep_iso[m]),
            .col_fail   (col_fail[m]),
            .col_bit0   (col_bit0[m]),
            .test_active(test_active[m]),
            .f_re       (f128_re[m]),
            .f_raddr    (f128_raddr[m*T128_AW+:T128_AW]),
            .f_rdata    (f128_rdata[m*T128_DW+:T128_DW]),
            .f_we       (f128_we[m]),
            .f_waddr    (f128_waddr[m*T128_AW+:T128_AW]),
            .f_wdata    (f128_wdata[m*T128_DW+:T128_DW]),
            .m_ren      ({m128_rcken[m], m128_re[m]}),
            .m_raddr    (m128_raddr[m*T128_AW+:T128_AW]),
            .m_dout     (m128_dout[m*T128_DW+:T128_DW]),
            .m_wen      ({m128_wcken[m], m128_we[m]}),
            .m_waddr    (m128_waddr[m*T128_AW+:T128_AW]),
            .m_din      (m128_din[m*T128_DW+:T128_DW])
        );
      end
    end

    if (SHAPE == SHAPE_S32) begin : g_s32
      wire [       NMEM-1:0] iso_unused = seg_iso;
      wire [       NMEM-1:0] f32_me;
      wire [       NMEM-1:0] f32_we;
      wire [NMEM*S32_AW-1:0] f32_addr;
      wire [NMEM*S32_DW-1:0] f32_wdata;
      wire [NMEM*S32_DW-1:0] f32_rdata;
      wire [       NMEM-1:0] m32_me;
      wire [       NMEM-1:0] m32_cken;
      wire [       NMEM-1:0] m32_we;
      wire [NMEM*S32_AW-1:0] m32_addr;
      wire [NMEM*S32_DW-1:0] m32_din;
      wire [NMEM*S32_DW-1:0] m32_dout;

      // Unpack the port bundles
      assign {f32_wdata, f32_addr, f32_we, f32_me} = func_in;
      assign func_out                              = f32_rdata;
      assign macro_out                             = {m32_din, m32_addr, m32_we, m32_cken, m32_me};
      assign m32_dout                              = macro_in;

      for (m = 0; m < NMEM; m = m + 1) begin : g_mem
        wm_collar_s32 #(
            .INFIELD(TRANSPARENT)
        ) u_collar (
            .clk        (clk),
            .rst_n      (rst_n),
            .sp_word    (tap_word[m*WORD_W+:WORD_W]),
            .sp_held    (held_word[m*(AW+2)+:AW+2]),
            .col_index  (m[CMD_IDX_W-1:0]),
            .iosel      (iosel[DW-1:0]),
            .iosel_n    (iosel_n[DW-1:0]),
            .hold_safe  (hold_modes_q[HOLD_SAFE]),
            .hold_clamp (hold_modes_q[HOLD_CLAMP]),
            .hold_intest(hold_modes_q[HOLD_INTEST]),
            .clamp_en   (clamp_upd[m*PPM+:PPM]),
            .keep_iso   (keep_iso[m]),
            .col_fail   (col_fail[m]),
            .col_bit0   (col_bit0[m]),
            .test_active(test_active[m]),
            .f_me       (f32_me[m]),
            .f_we       (f32_we[m]),
            .f_addr     (f32_addr[m*S32_AW+:S32_AW]),
            .f_wdata    (f32_wdata[m*S32_DW+:S32_DW]),
            .f_rdata    (f32_rdata[m*S32_DW+:S32_DW]),
            .m_ctrl     ({m32_we[m], m32_cken[m], m32_me[m]}),
            .m_addr     (m32_addr[m*S32_AW+:S32_AW]),
            .m_din      (m32_din[m*S32_DW+:S32_DW]),
            .m_dout     (m32_dout[m*S32_DW+:S32_DW])
        );
      end
    end

    // ROM collars, checked against their expected signatures
    if (SHAPE == SHAPE_R32) begin : g_r32
      wire [       NMEM-1:0] iso_unused = seg_iso | keep_iso;
      wire [         DW-1:0] iosel_n_unused = iosel_n[DW-1:0];
      wire [       NMEM-1:0] fr32_me;
      wire [NMEM*R32_AW-1:0] fr32_addr;
      wire [NMEM*R32_DW-1:0] fr32_rdata;
      wire [       NMEM-1:0] mr32_me;
      wire [       NMEM-1:0] mr32_cken;
      wire [NMEM*R32_AW-1:0] mr32_addr;
      wire [NMEM*R32_DW-1:0] mr32_dout;

      // Unpack the port bundles
      assign {fr32_addr, fr32_me} = func_in;
      assign func_out             = fr32_rdata;
      assign macro_out            = {mr32_addr, mr32_cken, mr32_me};
      assign mr32_dout            = macro_in;
      assign col_bit0             = {NMEM{1'b0}};

      for (m = 0; m < NMEM; m = m + 1) begin : g_mem
        wm_collar_r32 #(
            .SIGNATURE(SIGNATURES[m*R32_DW+:R32_DW])
        ) u_collar (
            .clk        (clk),
            .rst_n      (rst_n),
            .sp_word    (tap_word[m*WORD_W+:WORD_W]),
            .sp_held    (held_word[m*(AW+2)+:AW+2]),
            .col_index  (m[CMD_IDX_W-1:0]),
            .iosel      (iosel[DW-1:0]),
            .hold_safe  (hold_modes_q[HOLD_SAFE]),
            .hold_clamp (hold_modes_q[HOLD_CLAMP]),
            .hold_intest(hold_modes_q[HOLD_INTEST]),
            .clamp_en   (clamp_upd[m*PPM+:PPM]),
            .col_fail   (col_fail[m]),
            .test_active(test_active[m]),
            .f_me       (fr32_me[m]),
            .f_addr     (fr32_addr[m*R32_AW+:R32_AW]),
            .f_rdata    (fr32_rdata[m*R32_DW+:R32_DW]),
            .m_ctrl     ({mr32_cken[m], mr32_me[m]}),
            .m_addr     (mr32_addr[m*R32_AW+:R32_AW]),
            .m_dout     (mr32_dout[m*R32_DW+:R32_DW])
        );
      end
    end else begin : g_no_r32
      wire [NMEM*32-1:0] signature_unused = SIGNATURES;
    end

    // Repair chain
    if (REPAIR != 0) begin : g_chain
      localparam integer ROWS = wm_shape_spare_rows(SHAPE);
      localparam integer COLS = wm_shape_spare_cols(SHAPE);
      localparam integer ROW_W = wm_shape_row_w(SHAPE);

      reg                           own_ctrl_q;
      reg  [              NMEM-1:0] fuse_iso_q;
      wire                          ch_req;
      wire                          ch_ack;
      wire [         SEG_MAX_W-1:0] ch_rdata;
      wire [              NMEM-1:0] ch_iso;
      wire [    NMEM*SEG_MAX_W-1:0] ch_seg;
      wire [         NMEM*ROWS-1:0] rr_valid;
      wire [   NMEM*ROWS*ROW_W-1:0] rr_addr;
      wire [         NMEM*COLS-1:0] cr_valid;
      wire [NMEM*COLS*IO_IDX_W-1:0] cr_io;

      // Hand the chain to the controller while it is busy
      // The owner changes only between accesses, so an access of the fuse controller that
      // meets a run start completes before the controller takes over.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          own_ctrl_q <= 1'b0;
        end else if (!(own_ctrl_q ? ctrl_ch_req : fc_ch_req)) begin
          own_ctrl_q <= ctrl_busy;
        end
      end

      // Register the isolation of a fuse access once per memory for the collars
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fuse_iso_q <= {NMEM{1'b0}};
        end else begin
          fuse_iso_q <= fuse_iso;
        end
      end

      assign seg_iso = fuse_iso_q;

      // Start an access once its requester isolates the target
      // A fuse access isolates its memory through the registered copy, which is also what
      // the collar takes, so the copy stands for test_active and keeps the collars' wide net
      // off the path. The power-on load needs none, because func_rst_n holds every user.
      assign ch_iso  = own_ctrl_q ? test_active : ({NMEM{fuse_load}} | fuse_iso_q);
      assign ch_req  = own_ctrl_q ? ctrl_ch_req : fc_ch_req;

      wm_repair_chain #(
          .SHAPE(SHAPE),
          .NMEM (NMEM)
      ) u_chain (
          .clk       (clk),
          .rst_n     (rst_n),
          .ch_req    (ch_req),
          .ch_write  (own_ctrl_q ? ctrl_ch_write : fc_ch_write),
          .ch_mem    (own_ctrl_q ? ctrl_ch_mem : fc_ch_mem),
          .ch_wdata  (own_ctrl_q ? ctrl_ch_wdata : fc_ch_wdata),
          .ch_ack    (ch_ack),
          .ch_rdata  (ch_rdata),
          .ch_iso    (ch_iso),
          .ch_seg    (ch_seg),
          .ch_pending(fuse_pending)
      );

      assign ctrl_ch_ack   = own_ctrl_q && ch_ack;
      assign ctrl_ch_rdata = ch_rdata;
      assign fc_ch_ack     = !own_ctrl_q && ch_ack;
      assign fc_ch_rdata   = ch_rdata;

      // Drive the repair ports from the segments
      for (m = 0; m < NMEM; m = m + 1) begin : g_port
        wire [SEG_MAX_W-1:0] seg = ch_seg[m*SEG_MAX_W+:SEG_MAX_W];
        genvar k;

        for (k = 0; k < ROWS; k = k + 1) begin : g_row
          localparam integer LSB = wm_seg_row_lsb(SHAPE, k);
          assign rr_valid[m*ROWS+k]               = seg[LSB+SPF_VALID];
          assign rr_addr[(m*ROWS+k)*ROW_W+:ROW_W] = seg[LSB+SPF_ADDR_LSB+:ROW_W];
        end

        for (k = 0; k < COLS; k = k + 1) begin : g_col
          localparam integer LSB = wm_seg_col_lsb(SHAPE, k);
          assign cr_valid[m*COLS+k]                   = seg[LSB+SPF_VALID];
          assign cr_io[(m*COLS+k)*IO_IDX_W+:IO_IDX_W] = seg[LSB+SPF_ADDR_LSB+:IO_IDX_W];
        end
      end

      assign repair_out = {cr_io, cr_valid, rr_addr, rr_valid};
    end else begin : g_no_chain
      assign fuse_pending  = {NMEM{1'b0}};
      assign ctrl_ch_ack   = 1'b0;
      assign ctrl_ch_rdata = {SEG_MAX_W{1'b0}};
      assign fc_ch_ack     = 1'b0;
      assign fc_ch_rdata   = {SEG_MAX_W{1'b0}};
      assign seg_iso       = {NMEM{1'b0}};
      wire [2*SEG_MAX_W+2*CMD_IDX_W+NMEM+4:0] chain_unused = {
        fc_ch_req,
        ctrl_ch_req,
        ctrl_ch_write,
        ctrl_ch_mem,
        ctrl_ch_wdata,
        fuse_load,
        fc_ch_write,
        fc_ch_mem,
        fc_ch_wdata,
        fuse_iso
      };

      // Lean keeps the repair ports of a shape with spares at 0
      assign repair_out = {(NMEM * REPAIR_W) {1'b0}};
    end
  endgenerate

endmodule
