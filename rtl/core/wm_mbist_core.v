// MBIST core integration

module wm_mbist_core (
    clk,
    rst_n,
    core_rst_n,
    func_rst_n,
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    wsp_wrstn,
    wsp_selectwir,
    wsp_shiftwr,
    wsp_capturewr,
    wsp_updatewr,
    wsp_transferdr,
    wsp_wsi,
    wsp_wso,
    apb_rq_valid,
    apb_rq_write,
    apb_rq_addr,
    apb_rq_wdata,
    apb_rq_grant,
    apb_rs_rdata,
    apb_rs_err,
    irq,
    test_active,
    ift_req,
    ift_gnt,
    efuse_rd,
    efuse_addr,
    efuse_rdata,
    efuse_ready,
    efuse_pgm,
    efuse_bit,
    efuse_busy,
    f72_me,
    f72_we,
    f72_addr,
    f72_wdata,
    f72_rdata,
    f72_sec,
    f72_ded,
    m72_me,
    m72_cken,
    m72_we,
    m72_addr,
    m72_din,
    m72_dout,
    m72_rr_valid,
    m72_rr_addr,
    m72_cr_valid,
    m72_cr_io,
    f128_re,
    f128_raddr,
    f128_rdata,
    f128_we,
    f128_waddr,
    f128_wdata,
    m128_re,
    m128_rcken,
    m128_raddr,
    m128_dout,
    m128_we,
    m128_wcken,
    m128_waddr,
    m128_din,
    m128_rr_valid,
    m128_rr_addr,
    m128_cr_valid,
    m128_cr_io,
    f32_me,
    f32_we,
    f32_addr,
    f32_wdata,
    f32_rdata,
    m32_me,
    m32_cken,
    m32_we,
    m32_addr,
    m32_din,
    m32_dout,
    fr32_me,
    fr32_addr,
    fr32_rdata,
    mr32_me,
    mr32_cken,
    mr32_addr,
    mr32_dout
);

  parameter integer NUM_CLUSTERS = 4;
  parameter [7:0] CL_SHAPE = 8'h90;
  parameter [19:0] CL_MEMS = 20'h84108;
  parameter [127:0] CL_STAGES = {32'hFFAA5500, 32'hFFAA5500, 32'h0000FA50, 32'h0000FA50};
  parameter [2047:0] ROM_SIGNATURE = 2048'h0;
  parameter [31:0] IDCODE = 32'h1574D001;
  parameter integer FULL = 1;
  parameter integer INFIELD = 0;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"
  `include "wm_cluster.vh"
  `include "wm_repair.vh"
  `include "wm_infield.vh"

  localparam integer NC = NUM_CLUSTERS;
  localparam integer NM = wm_cl_total(CL_MEMS, NUM_CLUSTERS);
  localparam integer N72 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_S72);
  localparam integer N128 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_T128);
  localparam integer N32 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_S32);
  localparam integer NR32 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_R32);
  localparam integer NR32_PORTS = (NR32 > 0) ? NR32 : 1;
  localparam integer NIFT = (INFIELD != 0) ? NM : 1;

  // Cycles from the core reset's release until the collars' hold copies carry the wrapper
  // modes, two synchronizer flops and the registered copy
  localparam integer HOLD_COPY_DELAY = 3;

  // Clocks, resets and access
  input clk;
  input rst_n;
  output core_rst_n;
  output func_rst_n;
  input tck;
  input trst_n;
  input tms;
  input tdi;
  output tdo;
  output tdo_en;
  input [NC-1:0] wsp_wrstn;
  input [NC-1:0] wsp_selectwir;
  input [NC-1:0] wsp_shiftwr;
  input [NC-1:0] wsp_capturewr;
  input [NC-1:0] wsp_updatewr;
  input [NC-1:0] wsp_transferdr;
  input [NC-1:0] wsp_wsi;
  output [NC-1:0] wsp_wso;
  input apb_rq_valid;
  input apb_rq_write;
  input [REG_ADDR_W-1:0] apb_rq_addr;
  input [REG_DATA_W-1:0] apb_rq_wdata;
  output apb_rq_grant;
  output [REG_DATA_W-1:0] apb_rs_rdata;
  output apb_rs_err;
  output irq;
  output [NM-1:0] test_active;
  output [NIFT-1:0] ift_req;
  input [NIFT-1:0] ift_gnt;

  // eFuse macro
  output efuse_rd;
  output [FUSE_WADDR_W-1:0] efuse_addr;
  input [FUSE_WORD_W-1:0] efuse_rdata;
  input efuse_ready;
  output efuse_pgm;
  output [FUSE_BIT_W-1:0] efuse_bit;
  input efuse_busy;

  // S72 group
  input [N72-1:0] f72_me;
  input [N72-1:0] f72_we;
  input [N72*S72_AW-1:0] f72_addr;
  input [N72*S72_FDW-1:0] f72_wdata;
  output [N72*S72_FDW-1:0] f72_rdata;
  output [N72-1:0] f72_sec;
  output [N72-1:0] f72_ded;
  output [N72-1:0] m72_me;
  output [N72-1:0] m72_cken;
  output [N72-1:0] m72_we;
  output [N72*S72_AW-1:0] m72_addr;
  output [N72*S72_DW-1:0] m72_din;
  input [N72*S72_DW-1:0] m72_dout;
  output [N72*S72_SPARE_ROWS-1:0] m72_rr_valid;
  output [N72*S72_SPARE_ROWS*S72_ROW_W-1:0] m72_rr_addr;
  output [N72*S72_SPARE_COLS-1:0] m72_cr_valid;
  output [N72*S72_SPARE_COLS*IO_IDX_W-1:0] m72_cr_io;

  // T128 group
  input [N128-1:0] f128_re;
  input [N128*T128_AW-1:0] f128_raddr;
  output [N128*T128_DW-1:0] f128_rdata;
  input [N128-1:0] f128_we;
  input [N128*T128_AW-1:0] f128_waddr;
  input [N128*T128_DW-1:0] f128_wdata;
  output [N128-1:0] m128_re;
  output [N128-1:0] m128_rcken;
  output [N128*T128_AW-1:0] m128_raddr;
  input [N128*T128_DW-1:0] m128_dout;
  output [N128-1:0] m128_we;
  output [N128-1:0] m128_wcken;
  output [N128*T128_AW-1:0] m128_waddr;
  output [N128*T128_DW-1:0] m128_din;
  output [N128*T128_SPARE_ROWS-1:0] m128_rr_valid;
  output [N128*T128_SPARE_ROWS*T128_ROW_W-1:0] m128_rr_addr;
  output [N128*T128_SPARE_COLS-1:0] m128_cr_valid;
  output [N128*T128_SPARE_COLS*IO_IDX_W-1:0] m128_cr_io;

  // S32 group
  input [N32-1:0] f32_me;
  input [N32-1:0] f32_we;
  input [N32*S32_AW-1:0] f32_addr;
  input [N32*S32_DW-1:0] f32_wdata;
  output [N32*S32_DW-1:0] f32_rdata;
  output [N32-1:0] m32_me;
  output [N32-1:0] m32_cken;
  output [N32-1:0] m32_we;
  output [N32*S32_AW-1:0] m32_addr;
  output [N32*S32_DW-1:0] m32_din;
  input [N32*S32_DW-1:0] m32_dout;

  // R32 group, one unused field in a build without a ROM
  input [NR32_PORTS-1:0] fr32_me;
  input [NR32_PORTS*R32_AW-1:0] fr32_addr;
  output [NR32_PORTS*R32_DW-1:0] fr32_rdata;
  output [NR32_PORTS-1:0] mr32_me;
  output [NR32_PORTS-1:0] mr32_cken;
  output [NR32_PORTS*R32_AW-1:0] mr32_addr;
  input [NR32_PORTS*R32_DW-1:0] mr32_dout;

  // Synchronize core reset
  wire srst_n;

  wm_rst_sync u_rst_sync (
      .clk   (clk),
      .arst_n(rst_n),
      .srst_n(srst_n)
  );

  assign core_rst_n = srst_n;

  // Fuse controller and repair chain buses
  wire                    fuse_program;
  wire                    rsel_go;
  wire [   MEM_IDX_W-1:0] rsel_mem;
  wire                    rsel_busy;
  wire [2*REG_DATA_W-1:0] repair_data;
  wire                    fuse_busy;
  wire                    repair_ready;
  wire                    fuse_load;
  wire                    fuse_done_evt;
  wire                    fuse_err_evt;
  wire [ FUSE_USED_W-1:0] fstat_used;
  wire                    fstat_no_room;
  wire                    fstat_verify_err;
  wire                    fstat_bad_index;
  wire                    fstat_skipped;
  wire [          NM-1:0] fuse_iso;
  wire [          NM-1:0] fuse_pending;
  wire [          NC-1:0] fc_ch_req;
  wire                    fc_ch_write;
  wire [   CMD_IDX_W-1:0] fc_ch_mem;
  wire [   SEG_MAX_W-1:0] fc_ch_wdata;
  wire [          NC-1:0] fc_ch_ack;
  wire [NC*SEG_MAX_W-1:0] fc_ch_rdata;

  // Hold the memories' users until power-on repair is complete
  assign func_rst_n = repair_ready;

  // TAP and serial port network
  wire          tap_own_wir;
  wire          tap_own_wdr;
  wire          tap_own_xfr;
  wire          tap_capture_dr;
  wire          tap_shift_dr;
  wire          tap_update_dr;
  wire [NC-1:0] tap_segsel;
  wire          chain_tdo;
  wire [NC-1:0] wr_selectwir;
  wire [NC-1:0] wr_shiftwr;
  wire [NC-1:0] wr_capturewr;
  wire [NC-1:0] wr_updatewr;
  wire [NC-1:0] wr_transferdr;
  wire [NC-1:0] wr_wsi;
  wire [NC-1:0] wr_wso;

  wm_tap #(
      .NC    (NC),
      .IDCODE(IDCODE)
  ) u_tap (
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .tap_own_wir   (tap_own_wir),
      .tap_own_wdr   (tap_own_wdr),
      .tap_own_xfr   (tap_own_xfr),
      .tap_capture_dr(tap_capture_dr),
      .tap_shift_dr  (tap_shift_dr),
      .tap_update_dr (tap_update_dr),
      .tap_segsel    (tap_segsel),
      .chain_tdo     (chain_tdo)
  );

  wm_wsp_net #(
      .NC(NC)
  ) u_wsp_net (
      .tck           (tck),
      .trst_n        (trst_n),
      .tap_own_wir   (tap_own_wir),
      .tap_own_wdr   (tap_own_wdr),
      .tap_own_xfr   (tap_own_xfr),
      .tap_capture_dr(tap_capture_dr),
      .tap_shift_dr  (tap_shift_dr),
      .tap_update_dr (tap_update_dr),
      .tap_segsel    (tap_segsel),
      .tdi           (tdi),
      .chain_tdo     (chain_tdo),
      .wsp_selectwir (wsp_selectwir),
      .wsp_shiftwr   (wsp_shiftwr),
      .wsp_capturewr (wsp_capturewr),
      .wsp_updatewr  (wsp_updatewr),
      .wsp_transferdr(wsp_transferdr),
      .wsp_wsi       (wsp_wsi),
      .wsp_wso       (wsp_wso),
      .wr_selectwir  (wr_selectwir),
      .wr_shiftwr    (wr_shiftwr),
      .wr_capturewr  (wr_capturewr),
      .wr_updatewr   (wr_updatewr),
      .wr_transferdr (wr_transferdr),
      .wr_wsi        (wr_wsi),
      .wr_wso        (wr_wso)
  );

  // Register requests, APB first
  wire [           NUM_REQ-1:0] rq_valid;
  wire [           NUM_REQ-1:0] rq_write;
  wire [NUM_REQ*REG_ADDR_W-1:0] rq_addr;
  wire [NUM_REQ*REG_DATA_W-1:0] rq_wdata;
  wire [           NUM_REQ-1:0] rq_grant;
  wire [        REG_DATA_W-1:0] rs_rdata;
  wire                          rs_err;

  generate
    if (FULL != 0) begin : g_apb
      assign rq_valid[0]             = apb_rq_valid;
      assign rq_write[0]             = apb_rq_write;
      assign rq_addr[0+:REG_ADDR_W]  = apb_rq_addr;
      assign rq_wdata[0+:REG_DATA_W] = apb_rq_wdata;
      assign apb_rq_grant            = rq_grant[0];
      assign apb_rs_rdata            = rs_rdata;
      assign apb_rs_err              = rs_err;
    end else begin : g_no_apb
      assign rq_valid[0]             = 1'b0;
      assign rq_write[0]             = 1'b0;
      assign rq_addr[0+:REG_ADDR_W]  = {REG_ADDR_W{1'b0}};
      assign rq_wdata[0+:REG_DATA_W] = {REG_DATA_W{1'b0}};
      assign apb_rq_grant            = 1'b0;
      assign apb_rs_rdata            = {REG_DATA_W{1'b0}};
      assign apb_rs_err              = 1'b0;
      wire apb_unused = |{apb_rq_valid, apb_rq_write, apb_rq_addr, apb_rq_wdata, rq_grant[0]};
    end
  endgenerate

  // Run control and controller buses
  wire                                 run_start;
  wire [                       NC-1:0] run_abort;
  wire [                 BUDGET_W-1:0] cfg_budget;
  wire [                       NM-1:0] cfg_run_sel;
  wire [              NM*WEIGHT_W-1:0] cfg_weight;
  wire [                 NM*RES_W-1:0] sched_result;
  wire [                       NC-1:0] sched_busy;
  wire [                       NC-1:0] sched_done;
  wire                                 sched_aborted;
  wire [                       NC-1:0] sched_done_evt;
  wire                                 sched_fail_evt;
  wire                                 sched_unrep_evt;
  wire                                 sched_abort_evt;
  wire [                       NC-1:0] cl_hold;

  wire [                 NC*CFG_W-1:0] ctrl_cfg;
  wire [               NC*PAUSE_W-1:0] ctrl_pause;
  wire [              NC*DIAG_N_W-1:0] ctrl_diag_start;
  wire [             NC*STOP_AT_W-1:0] ctrl_stop_at;
  wire [                       NC-1:0] ctrl_fifo_pop;
  wire [                       NC-1:0] ctrl_readout_go;
  wire [         NC*ROUT_COLLAR_W-1:0] ctrl_readout_collar;
  wire [         NC*ROUT_WINDOW_W-1:0] ctrl_readout_window;
  wire [             NC*STOP_AT_W-1:0] ctrl_diag_head;
  wire [                       NC-1:0] ctrl_diag_head_valid;
  wire [              NC*MAX_MEMS-1:0] ctrl_diag_map;
  wire [          NC*DIAG_COUNT_W-1:0] ctrl_diag_count;
  wire [                       NC-1:0] ctrl_diag_overflow;
  wire [                       NC-1:0] ctrl_diag_stopped;
  wire [                       NC-1:0] ctrl_diag_filled;
  wire [                NC*DROP_W-1:0] ctrl_diag_dropped;
  wire [                       NC-1:0] ctrl_overflow_evt;
  wire [                       NC-1:0] ctrl_fail_evt;
  wire [                       NC-1:0] ctrl_readout_busy;
  wire [            NC*REG_DATA_W-1:0] ctrl_readout_data;
  wire [                 NC*CST_W-1:0] ctrl_state;
  wire [            NC*ELEM_IDX_W-1:0] ctrl_element;
  wire [                       NC-1:0] ctrl_wrapper_abort;
  wire [                       NC-1:0] ctrl_batch_checked;
  wire [                       NC-1:0] ctrl_repair_report;
  wire [               NC*RSTAT_W-1:0] ctrl_repair_status;

  wire [                       NC-1:0] ctrl_busy;
  wire [                       NC-1:0] ctrl_batch_done;
  wire [              NC*MAX_MEMS-1:0] ctrl_batch_fail;
  wire [                       NC-1:0] ctrl_batch_early;
  wire [                       NC-1:0] ctrl_list_stop;
  wire [                       NC-1:0] ctrl_batch_start;
  wire [              NC*MAX_MEMS-1:0] ctrl_batch_mask;
  wire [                       NC-1:0] ctrl_abort;

  // In-field sequencer buses
  wire                                 cfg_ift_enable;
  wire [             IFT_PERIOD_W-1:0] cfg_ift_period;
  wire [               IFT_WAIT_W-1:0] cfg_ift_wait;
  wire [                       NM-1:0] cfg_ift_elig;
  wire                                 ift_restart;
  wire                                 ift_kick;
  wire                                 ift_loss_ack;
  wire                                 ift_take;
  wire                                 ift_want;
  wire                                 ift_busy;
  wire                                 ift_lost;
  wire [                IFT_OUT_W-1:0] ift_outcome;
  wire [                MEM_IDX_W-1:0] ift_memory;
  wire [              IFT_COUNT_W-1:0] ift_count;
  wire                                 ift_fail_evt;
  wire                                 ift_other_evt;
  wire [                       NM-1:0] ift_keep_iso;
  wire [                       NC-1:0] ctrl_ift_launch;
  wire [                CMD_IDX_W-1:0] ctrl_ift_mem;
  wire [                       NC-1:0] ctrl_ift_stop;
  wire [                       NC-1:0] ctrl_ift_ret_valid;
  wire [            NC*ELEM_IDX_W-1:0] ctrl_ift_ret_elem;
  wire [                       NC-1:0] ctrl_ift_ret_parity;
  wire [                       NC-1:0] ctrl_ift_ret_bit0;
  wire [                       NC-1:0] ctrl_ift_dirty;
  wire [                       NC-1:0] ctrl_ift_end;
  wire [                       NC-1:0] ctrl_ift_early;
  wire [                       NC-1:0] ctrl_ift_held;
  wire [                       NC-1:0] ctrl_ift_rom_fail;

  // Program store fetch ports, four controllers wide
  wire                                 ps_we;
  wire [              PROG_ADDR_W-1:0] ps_waddr;
  wire [                   ELEM_W-1:0] ps_wdata;
  wire                                 ps_rd;
  wire [              PROG_ADDR_W-1:0] ps_raddr;
  wire [                   ELEM_W-1:0] ps_rdata;
  wire [             MAX_CLUSTERS-1:0] fetch_req;
  wire [MAX_CLUSTERS*FETCH_ADDR_W-1:0] fetch_addr;
  wire [             MAX_CLUSTERS-1:0] fetch_gnt;
  wire [                   ELEM_W-1:0] fetch_data;
  wire [             MAX_CLUSTERS-1:0] fetch_valid;

  // Clusters
  genvar c;
  generate
    for (c = 0; c < MAX_CLUSTERS; c = c + 1) begin : g_cl
      if (c < NC) begin : g_built
        localparam integer SHAPE = wm_cl_shape(CL_SHAPE, c);
        localparam integer NMEM = wm_cl_mems(CL_MEMS, c);
        localparam integer FIRST = wm_cl_first(CL_MEMS, c);
        localparam integer SFIRST = wm_cl_shape_first(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE, c);
        localparam integer DW = wm_shape_dw(SHAPE);
        localparam integer FUNC_IN_W = wm_cl_func_in_w(SHAPE);
        localparam integer FUNC_OUT_W = wm_cl_func_out_w(SHAPE);
        localparam integer MACRO_OUT_W = wm_cl_macro_out_w(SHAPE);
        localparam integer REPAIR_W = wm_cl_repair_w(SHAPE);

        wire [  NMEM*FUNC_IN_W-1:0] func_in;
        wire [ NMEM*FUNC_OUT_W-1:0] func_out;
        wire [NMEM*MACRO_OUT_W-1:0] macro_out;
        wire [         NMEM*DW-1:0] macro_in;
        wire [   NMEM*REPAIR_W-1:0] repair_out;

        wm_cluster #(
            .SHAPE     (SHAPE),
            .NMEM      (NMEM),
            .STAGES    (CL_STAGES[c*CL_STAGES_W+:CL_STAGES_W]),
            .FULL      (FULL),
            .SIGNATURES(ROM_SIGNATURE[FIRST*R32_DW+:NMEM*R32_DW]),
            .INFIELD   (INFIELD)
        ) u_cluster (
            .clk                 (clk),
            .rst_n               (srst_n),
            .arst_n              (rst_n),
            .tck                 (tck),
            .trst_n              (trst_n),
            .wsp_wrstn           (wsp_wrstn[c]),
            .wr_selectwir        (wr_selectwir[c]),
            .wr_shiftwr          (wr_shiftwr[c]),
            .wr_capturewr        (wr_capturewr[c]),
            .wr_updatewr         (wr_updatewr[c]),
            .wr_transferdr       (wr_transferdr[c]),
            .wr_wsi              (wr_wsi[c]),
            .wr_wso              (wr_wso[c]),
            .rq_valid            (rq_valid[1+c]),
            .rq_write            (rq_write[1+c]),
            .rq_addr             (rq_addr[(1+c)*REG_ADDR_W+:REG_ADDR_W]),
            .rq_wdata            (rq_wdata[(1+c)*REG_DATA_W+:REG_DATA_W]),
            .rq_grant            (rq_grant[1+c]),
            .rs_rdata            (rs_rdata),
            .rs_err              (rs_err),
            .cl_hold             (cl_hold[c]),
            .run_start           (run_start),
            .ctrl_cfg            (ctrl_cfg[c*CFG_W+:CFG_W]),
            .ctrl_pause          (ctrl_pause[c*PAUSE_W+:PAUSE_W]),
            .ctrl_diag_start     (ctrl_diag_start[c*DIAG_N_W+:DIAG_N_W]),
            .ctrl_stop_at        (ctrl_stop_at[c*STOP_AT_W+:STOP_AT_W]),
            .ctrl_fifo_pop       (ctrl_fifo_pop[c]),
            .ctrl_readout_go     (ctrl_readout_go[c]),
            .ctrl_readout_collar (ctrl_readout_collar[c*ROUT_COLLAR_W+:ROUT_COLLAR_W]),
            .ctrl_readout_window (ctrl_readout_window[c*ROUT_WINDOW_W+:ROUT_WINDOW_W]),
            .ctrl_batch_start    (ctrl_batch_start[c]),
            .ctrl_batch_mask     (ctrl_batch_mask[c*MAX_MEMS+:MAX_MEMS]),
            .ctrl_abort          (ctrl_abort[c]),
            .ctrl_busy           (ctrl_busy[c]),
            .ctrl_batch_done     (ctrl_batch_done[c]),
            .ctrl_batch_checked  (ctrl_batch_checked[c]),
            .ctrl_batch_fail     (ctrl_batch_fail[c*MAX_MEMS+:MAX_MEMS]),
            .ctrl_batch_early    (ctrl_batch_early[c]),
            .ctrl_list_stop      (ctrl_list_stop[c]),
            .ctrl_state          (ctrl_state[c*CST_W+:CST_W]),
            .ctrl_element        (ctrl_element[c*ELEM_IDX_W+:ELEM_IDX_W]),
            .ctrl_wrapper_abort  (ctrl_wrapper_abort[c]),
            .ctrl_diag_head      (ctrl_diag_head[c*STOP_AT_W+:STOP_AT_W]),
            .ctrl_diag_head_valid(ctrl_diag_head_valid[c]),
            .ctrl_diag_map       (ctrl_diag_map[c*MAX_MEMS+:MAX_MEMS]),
            .ctrl_diag_count     (ctrl_diag_count[c*DIAG_COUNT_W+:DIAG_COUNT_W]),
            .ctrl_diag_overflow  (ctrl_diag_overflow[c]),
            .ctrl_diag_stopped   (ctrl_diag_stopped[c]),
            .ctrl_diag_filled    (ctrl_diag_filled[c]),
            .ctrl_diag_dropped   (ctrl_diag_dropped[c*DROP_W+:DROP_W]),
            .ctrl_overflow_evt   (ctrl_overflow_evt[c]),
            .ctrl_fail_evt       (ctrl_fail_evt[c]),
            .ctrl_readout_busy   (ctrl_readout_busy[c]),
            .ctrl_readout_data   (ctrl_readout_data[c*REG_DATA_W+:REG_DATA_W]),
            .ctrl_repair_report  (ctrl_repair_report[c]),
            .ctrl_repair_status  (ctrl_repair_status[c*RSTAT_W+:RSTAT_W]),
            .fetch_req           (fetch_req[c]),
            .fetch_addr          (fetch_addr[c*FETCH_ADDR_W+:FETCH_ADDR_W]),
            .fetch_gnt           (fetch_gnt[c]),
            .fetch_valid         (fetch_valid[c]),
            .fetch_data          (fetch_data),
            .fuse_load           (fuse_load),
            .fuse_iso            (fuse_iso[FIRST+:NMEM]),
            .fuse_pending        (fuse_pending[FIRST+:NMEM]),
            .fc_ch_req           (fc_ch_req[c]),
            .fc_ch_write         (fc_ch_write),
            .fc_ch_mem           (fc_ch_mem),
            .fc_ch_wdata         (fc_ch_wdata),
            .fc_ch_ack           (fc_ch_ack[c]),
            .fc_ch_rdata         (fc_ch_rdata[c*SEG_MAX_W+:SEG_MAX_W]),
            .test_active         (test_active[FIRST+:NMEM]),
            .ift_keep_iso        (ift_keep_iso[FIRST+:NMEM]),
            .ift_launch          (ctrl_ift_launch[c]),
            .ift_mem             (ctrl_ift_mem),
            .ift_stop            (ctrl_ift_stop[c]),
            .ift_ret_valid       (ctrl_ift_ret_valid[c]),
            .ift_ret_elem        (ctrl_ift_ret_elem[c*ELEM_IDX_W+:ELEM_IDX_W]),
            .ift_ret_parity      (ctrl_ift_ret_parity[c]),
            .ift_ret_bit0        (ctrl_ift_ret_bit0[c]),
            .ift_dirty           (ctrl_ift_dirty[c]),
            .ift_end             (ctrl_ift_end[c]),
            .ift_early           (ctrl_ift_early[c]),
            .ift_held            (ctrl_ift_held[c]),
            .ift_rom_fail        (ctrl_ift_rom_fail[c]),
            .func_in             (func_in),
            .func_out            (func_out),
            .macro_out           (macro_out),
            .macro_in            (macro_in),
            .repair_out          (repair_out)
        );

        // Pack the shape's ports of the cluster's memories
        if (SHAPE == SHAPE_S72) begin : g_ports72
          localparam integer ROWS = S72_SPARE_ROWS;
          localparam integer COLS = S72_SPARE_COLS;

          assign func_in = {
            f72_wdata[SFIRST*S72_FDW+:NMEM*S72_FDW],
            f72_addr[SFIRST*S72_AW+:NMEM*S72_AW],
            f72_we[SFIRST+:NMEM],
            f72_me[SFIRST+:NMEM]
          };
          assign {
            f72_ded[SFIRST+:NMEM], f72_sec[SFIRST+:NMEM], f72_rdata[SFIRST*S72_FDW+:NMEM*S72_FDW]
          } = func_out;
          assign {
            m72_din[SFIRST*S72_DW+:NMEM*S72_DW],
            m72_addr[SFIRST*S72_AW+:NMEM*S72_AW],
            m72_we[SFIRST+:NMEM],
            m72_cken[SFIRST+:NMEM],
            m72_me[SFIRST+:NMEM]
          } = macro_out;
          assign macro_in = m72_dout[SFIRST*S72_DW+:NMEM*S72_DW];
          assign {
            m72_cr_io[SFIRST*COLS*IO_IDX_W+:NMEM*COLS*IO_IDX_W],
            m72_cr_valid[SFIRST*COLS+:NMEM*COLS],
            m72_rr_addr[SFIRST*ROWS*S72_ROW_W+:NMEM*ROWS*S72_ROW_W],
            m72_rr_valid[SFIRST*ROWS+:NMEM*ROWS]
          } = repair_out;
        end

        if (SHAPE == SHAPE_T128) begin : g_ports128
          localparam integer ROWS = T128_SPARE_ROWS;
          localparam integer COLS = T128_SPARE_COLS;

          assign func_in = {
            f128_wdata[SFIRST*T128_DW+:NMEM*T128_DW],
            f128_waddr[SFIRST*T128_AW+:NMEM*T128_AW],
            f128_we[SFIRST+:NMEM],
            f128_raddr[SFIRST*T128_AW+:NMEM*T128_AW],
            f128_re[SFIRST+:NMEM]
          };
          assign f128_rdata[SFIRST*T128_DW+:NMEM*T128_DW] = func_out;
          assign {
            m128_din[SFIRST*T128_DW+:NMEM*T128_DW],
            m128_waddr[SFIRST*T128_AW+:NMEM*T128_AW],
            m128_wcken[SFIRST+:NMEM],
            m128_we[SFIRST+:NMEM],
            m128_raddr[SFIRST*T128_AW+:NMEM*T128_AW],
            m128_rcken[SFIRST+:NMEM],
            m128_re[SFIRST+:NMEM]
          } = macro_out;
          assign macro_in = m128_dout[SFIRST*T128_DW+:NMEM*T128_DW];
          assign {
            m128_cr_io[SFIRST*COLS*IO_IDX_W+:NMEM*COLS*IO_IDX_W],
            m128_cr_valid[SFIRST*COLS+:NMEM*COLS],
            m128_rr_addr[SFIRST*ROWS*T128_ROW_W+:NMEM*ROWS*T128_ROW_W],
            m128_rr_valid[SFIRST*ROWS+:NMEM*ROWS]
          } = repair_out;
        end

        if (SHAPE == SHAPE_S32) begin : g_ports32
          assign func_in = {
            f32_wdata[SFIRST*S32_DW+:NMEM*S32_DW],
            f32_addr[SFIRST*S32_AW+:NMEM*S32_AW],
            f32_we[SFIRST+:NMEM],
            f32_me[SFIRST+:NMEM]
          };
          assign f32_rdata[SFIRST*S32_DW+:NMEM*S32_DW] = func_out;
          assign {
            m32_din[SFIRST*S32_DW+:NMEM*S32_DW],
            m32_addr[SFIRST*S32_AW+:NMEM*S32_AW],
            m32_we[SFIRST+:NMEM],
            m32_cken[SFIRST+:NMEM],
            m32_me[SFIRST+:NMEM]
          } = macro_out;
          assign macro_in = m32_dout[SFIRST*S32_DW+:NMEM*S32_DW];
          wire [NMEM*REPAIR_W-1:0] repair_unused = repair_out;
        end

        if (SHAPE == SHAPE_R32) begin : g_portsr32
          assign func_in = {fr32_addr[SFIRST*R32_AW+:NMEM*R32_AW], fr32_me[SFIRST+:NMEM]};
          assign fr32_rdata[SFIRST*R32_DW+:NMEM*R32_DW] = func_out;
          assign {
            mr32_addr[SFIRST*R32_AW+:NMEM*R32_AW],
            mr32_cken[SFIRST+:NMEM],
            mr32_me[SFIRST+:NMEM]
          } = macro_out;
          assign macro_in = mr32_dout[SFIRST*R32_DW+:NMEM*R32_DW];
          wire [NMEM*REPAIR_W-1:0] repair_unused = repair_out;
        end
      end else begin : g_absent
        assign fetch_req[c]                             = 1'b0;
        assign fetch_addr[c*FETCH_ADDR_W+:FETCH_ADDR_W] = {FETCH_ADDR_W{1'b0}};
        assign rq_valid[1+c]                            = 1'b0;
        assign rq_write[1+c]                            = 1'b0;
        assign rq_addr[(1+c)*REG_ADDR_W+:REG_ADDR_W]    = {REG_ADDR_W{1'b0}};
        assign rq_wdata[(1+c)*REG_DATA_W+:REG_DATA_W]   = {REG_DATA_W{1'b0}};
        wire absent_unused = rq_grant[1+c] | fetch_gnt[c] | fetch_valid[c];
      end
    end
  endgenerate

  // Tie off the R32 group of a build without a ROM
  // The group keeps one field so that every build has the same ports.
  generate
    if (NR32 == 0) begin : g_no_r32
      wire r32_unused = |{fr32_me, fr32_addr, mr32_dout};

      assign fr32_rdata = {R32_DW{1'b0}};
      assign mr32_me    = 1'b0;
      assign mr32_cken  = 1'b0;
      assign mr32_addr  = {R32_AW{1'b0}};
    end
  endgenerate

  // Program store
  wm_prog_store u_prog_store (
      .clk        (clk),
      .rst_n      (srst_n),
      .ps_we      (ps_we),
      .ps_waddr   (ps_waddr),
      .ps_wdata   (ps_wdata),
      .ps_rd      (ps_rd),
      .ps_raddr   (ps_raddr),
      .ps_rdata   (ps_rdata),
      .fetch_req  (fetch_req),
      .fetch_addr (fetch_addr),
      .fetch_gnt  (fetch_gnt),
      .fetch_data (fetch_data),
      .fetch_valid(fetch_valid)
  );

  // Register map
  wm_regmap #(
      .NC      (NC),
      .NM      (NM),
      .CL_SHAPE(CL_SHAPE),
      .CL_MEMS (CL_MEMS),
      .FULL    (FULL),
      .INFIELD (INFIELD)
  ) u_regmap (
      .clk                 (clk),
      .rst_n               (srst_n),
      .rq_valid            (rq_valid),
      .rq_write            (rq_write),
      .rq_addr             (rq_addr),
      .rq_wdata            (rq_wdata),
      .rq_grant            (rq_grant),
      .rs_rdata            (rs_rdata),
      .rs_err              (rs_err),
      .run_start           (run_start),
      .run_abort           (run_abort),
      .cfg_budget          (cfg_budget),
      .cfg_run_sel         (cfg_run_sel),
      .cfg_weight          (cfg_weight),
      .sched_result        (sched_result),
      .sched_busy          (sched_busy),
      .sched_done          (sched_done),
      .sched_aborted       (sched_aborted),
      .sched_done_evt      (sched_done_evt),
      .sched_fail_evt      (sched_fail_evt),
      .sched_unrep_evt     (sched_unrep_evt),
      .sched_abort_evt     (sched_abort_evt),
      .repair_ready        (repair_ready),
      .fuse_busy           (fuse_busy),
      .cl_hold             (cl_hold),
      .fuse_program        (fuse_program),
      .rsel_go             (rsel_go),
      .rsel_mem            (rsel_mem),
      .rsel_busy           (rsel_busy),
      .repair_data         (repair_data),
      .fstat_used          (fstat_used),
      .fstat_flags         ({fstat_skipped, fstat_bad_index, fstat_verify_err, fstat_no_room}),
      .fuse_done_evt       (fuse_done_evt),
      .fuse_err_evt        (fuse_err_evt),
      .ps_we               (ps_we),
      .ps_waddr            (ps_waddr),
      .ps_wdata            (ps_wdata),
      .ps_rd               (ps_rd),
      .ps_raddr            (ps_raddr),
      .ps_rdata            (ps_rdata),
      .ctrl_cfg            (ctrl_cfg),
      .ctrl_pause          (ctrl_pause),
      .ctrl_diag_start     (ctrl_diag_start),
      .ctrl_stop_at        (ctrl_stop_at),
      .ctrl_fifo_pop       (ctrl_fifo_pop),
      .ctrl_readout_go     (ctrl_readout_go),
      .ctrl_readout_collar (ctrl_readout_collar),
      .ctrl_readout_window (ctrl_readout_window),
      .ctrl_diag_head      (ctrl_diag_head),
      .ctrl_diag_head_valid(ctrl_diag_head_valid),
      .ctrl_diag_map       (ctrl_diag_map),
      .ctrl_diag_count     (ctrl_diag_count),
      .ctrl_diag_overflow  (ctrl_diag_overflow),
      .ctrl_diag_stopped   (ctrl_diag_stopped),
      .ctrl_diag_filled    (ctrl_diag_filled),
      .ctrl_diag_dropped   (ctrl_diag_dropped),
      .ctrl_overflow_evt   (ctrl_overflow_evt),
      .ctrl_readout_busy   (ctrl_readout_busy),
      .ctrl_readout_data   (ctrl_readout_data),
      .ctrl_state          (ctrl_state),
      .ctrl_element        (ctrl_element),
      .ctrl_wrapper_abort  (ctrl_wrapper_abort),
      .ctrl_repair_status  (ctrl_repair_status),
      .cfg_ift_enable      (cfg_ift_enable),
      .cfg_ift_period      (cfg_ift_period),
      .cfg_ift_wait        (cfg_ift_wait),
      .cfg_ift_elig        (cfg_ift_elig),
      .ift_restart         (ift_restart),
      .ift_kick            (ift_kick),
      .ift_loss_ack        (ift_loss_ack),
      .ift_take            (ift_take),
      .ift_want            (ift_want),
      .ift_busy            (ift_busy),
      .ift_lost            (ift_lost),
      .ift_outcome         (ift_outcome),
      .ift_memory          (ift_memory),
      .ift_count           (ift_count),
      .ift_fail_evt        (ift_fail_evt),
      .ift_other_evt       (ift_other_evt),
      .irq                 (irq)
  );

  // Fuse controller, Full only
  generate
    if (FULL != 0) begin : g_fuse
      wm_fuse_ctrl #(
          .NUM_CLUSTERS(NUM_CLUSTERS),
          .CL_SHAPE    (CL_SHAPE),
          .CL_MEMS     (CL_MEMS)
      ) u_fuse_ctrl (
          .clk             (clk),
          .rst_n           (srst_n),
          .efuse_rd        (efuse_rd),
          .efuse_addr      (efuse_addr),
          .efuse_rdata     (efuse_rdata),
          .efuse_ready     (efuse_ready),
          .efuse_pgm       (efuse_pgm),
          .efuse_bit       (efuse_bit),
          .efuse_busy      (efuse_busy),
          .fuse_program    (fuse_program),
          .rsel_go         (rsel_go),
          .rsel_mem        (rsel_mem),
          .rsel_busy       (rsel_busy),
          .repair_data     (repair_data),
          .fuse_busy       (fuse_busy),
          .repair_ready    (repair_ready),
          .fuse_load       (fuse_load),
          .fuse_done_evt   (fuse_done_evt),
          .fuse_err_evt    (fuse_err_evt),
          .fstat_used      (fstat_used),
          .fstat_no_room   (fstat_no_room),
          .fstat_verify_err(fstat_verify_err),
          .fstat_bad_index (fstat_bad_index),
          .fstat_skipped   (fstat_skipped),
          .fuse_iso        (fuse_iso),
          .fuse_pending    (fuse_pending),
          .fc_ch_req       (fc_ch_req),
          .fc_ch_write     (fc_ch_write),
          .fc_ch_mem       (fc_ch_mem),
          .fc_ch_wdata     (fc_ch_wdata),
          .fc_ch_ack       (fc_ch_ack),
          .fc_ch_rdata     (fc_ch_rdata)
      );
    end else begin : g_no_fuse
      wire fuse_unused = |{fuse_program, rsel_go, rsel_mem, fc_ch_ack, fc_ch_rdata, efuse_rdata,
          efuse_ready, efuse_busy, fuse_load, fc_ch_write, fc_ch_mem, fc_ch_wdata, fuse_pending};

      assign efuse_rd         = 1'b0;
      assign efuse_addr       = {FUSE_WADDR_W{1'b0}};
      assign efuse_pgm        = 1'b0;
      assign efuse_bit        = {FUSE_BIT_W{1'b0}};
      assign rsel_busy        = 1'b0;
      assign repair_data      = {(2 * REG_DATA_W) {1'b0}};
      assign fuse_busy        = 1'b0;
      assign fuse_load        = 1'b0;
      assign fuse_done_evt    = 1'b0;
      assign fuse_err_evt     = 1'b0;
      assign fstat_used       = {FUSE_USED_W{1'b0}};
      assign fstat_no_room    = 1'b0;
      assign fstat_verify_err = 1'b0;
      assign fstat_bad_index  = 1'b0;
      assign fstat_skipped    = 1'b0;
      assign fuse_iso         = {NM{1'b0}};
      assign fc_ch_req        = {NC{1'b0}};
      assign fc_ch_write      = 1'b0;
      assign fc_ch_mem        = {CMD_IDX_W{1'b0}};
      assign fc_ch_wdata      = {SEG_MAX_W{1'b0}};

      // Report ready once the hold copies are valid
      // Lean has no power-on load to wait for, so a wrapper hold kept across a core reset
      // would otherwise reach the collars after the first functional access.
      reg [HOLD_COPY_DELAY-1:0] ready_q;

      always @(posedge clk or negedge srst_n) begin
        if (!srst_n) begin
          ready_q <= {HOLD_COPY_DELAY{1'b0}};
        end else begin
          ready_q <= {ready_q[HOLD_COPY_DELAY-2:0], 1'b1};
        end
      end

      assign repair_ready = ready_q[HOLD_COPY_DELAY-1];
    end
  endgenerate

  // Scheduler
  wm_sched #(
      .NC      (NC),
      .NM      (NM),
      .CL_SHAPE(CL_SHAPE),
      .CL_MEMS (CL_MEMS),
      .FULL    (FULL)
  ) u_sched (
      .clk             (clk),
      .rst_n           (srst_n),
      .run_start       (run_start),
      .run_abort       (run_abort),
      .cl_hold         (cl_hold),
      .cfg_budget      (cfg_budget),
      .cfg_run_sel     (cfg_run_sel),
      .cfg_weight      (cfg_weight),
      .ctrl_busy       (ctrl_busy),
      .ctrl_batch_done (ctrl_batch_done),
      .ctrl_checked    (ctrl_batch_checked),
      .ctrl_batch_fail (ctrl_batch_fail),
      .ctrl_batch_early(ctrl_batch_early),
      .ctrl_list_stop  (ctrl_list_stop),
      .ctrl_report     (ctrl_repair_report),
      .ctrl_report_data(ctrl_repair_status),
      .ctrl_batch_start(ctrl_batch_start),
      .ctrl_batch_mask (ctrl_batch_mask),
      .ctrl_abort      (ctrl_abort),
      .sched_result    (sched_result),
      .sched_busy      (sched_busy),
      .sched_done      (sched_done),
      .sched_aborted   (sched_aborted),
      .sched_done_evt  (sched_done_evt),
      .sched_fail_evt  (sched_fail_evt),
      .sched_unrep_evt (sched_unrep_evt),
      .sched_abort_evt (sched_abort_evt)
  );

  // In-field sequencer
  generate
    if (INFIELD != 0) begin : g_infield
      wm_infield_seq #(
          .NC      (NC),
          .NM      (NM),
          .CL_SHAPE(CL_SHAPE),
          .CL_MEMS (CL_MEMS)
      ) u_infield_seq (
          .clk                (clk),
          .rst_n              (srst_n),
          .cfg_enable         (cfg_ift_enable),
          .cfg_period         (cfg_ift_period),
          .cfg_wait           (cfg_ift_wait),
          .cfg_elig           (cfg_ift_elig),
          .cfg_weight         (cfg_weight),
          .cfg_budget         (cfg_budget),
          .ift_restart        (ift_restart),
          .ift_kick           (ift_kick),
          .ift_loss_ack       (ift_loss_ack),
          .ift_take           (ift_take),
          .ift_want           (ift_want),
          .ift_busy           (ift_busy),
          .ift_lost           (ift_lost),
          .ift_outcome        (ift_outcome),
          .ift_memory         (ift_memory),
          .ift_count          (ift_count),
          .ift_fail_evt       (ift_fail_evt),
          .ift_other_evt      (ift_other_evt),
          .run_abort          (run_abort),
          .cl_hold            (cl_hold),
          .ift_req            (ift_req),
          .ift_gnt            (ift_gnt),
          .ift_keep_iso       (ift_keep_iso),
          .ctrl_ift_launch    (ctrl_ift_launch),
          .ctrl_ift_mem       (ctrl_ift_mem),
          .ctrl_ift_stop      (ctrl_ift_stop),
          .ctrl_ift_ret_valid (ctrl_ift_ret_valid),
          .ctrl_ift_ret_elem  (ctrl_ift_ret_elem),
          .ctrl_ift_ret_parity(ctrl_ift_ret_parity),
          .ctrl_ift_ret_bit0  (ctrl_ift_ret_bit0),
          .ctrl_ift_dirty     (ctrl_ift_dirty),
          .ctrl_ift_end       (ctrl_ift_end),
          .ctrl_ift_early     (ctrl_ift_early),
          .ctrl_ift_held      (ctrl_ift_held),
          .ctrl_ift_rom_fail  (ctrl_ift_rom_fail)
      );
    end else begin : g_no_infield
      wire ift_unused = |{ift_gnt, cfg_ift_enable, cfg_ift_period, cfg_ift_wait, cfg_ift_elig,
          ift_restart, ift_kick, ift_loss_ack, ift_take, ctrl_ift_ret_valid, ctrl_ift_ret_elem,
          ctrl_ift_ret_parity, ctrl_ift_ret_bit0, ctrl_ift_dirty, ctrl_ift_end, ctrl_ift_early,
          ctrl_ift_held, ctrl_ift_rom_fail};

      assign ift_req         = 1'b0;
      assign ift_want        = 1'b0;
      assign ift_busy        = 1'b0;
      assign ift_lost        = 1'b0;
      assign ift_outcome     = {IFT_OUT_W{1'b0}};
      assign ift_memory      = {MEM_IDX_W{1'b0}};
      assign ift_count       = {IFT_COUNT_W{1'b0}};
      assign ift_fail_evt    = 1'b0;
      assign ift_other_evt   = 1'b0;
      assign ift_keep_iso    = {NM{1'b0}};
      assign ctrl_ift_launch = {NC{1'b0}};
      assign ctrl_ift_mem    = {CMD_IDX_W{1'b0}};
      assign ctrl_ift_stop   = {NC{1'b0}};
    end
  endgenerate

  wire [NC-1:0] fail_evt_unused = ctrl_fail_evt;

endmodule
