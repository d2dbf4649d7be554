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
    cfg_repair,
    run_start,
    batch_start,
    batch_mask,
    abort,
    hold,
    batch_done,
    batch_checked,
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
    ret_bit0,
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
    readout_data,
    an_clear,
    an_reload,
    an_seg,
    an_second,
    an_tmap_groups,
    an_has_unused,
    an_second_ok,
    an_wr_kind,
    an_wdata,
    an_spare_pass,
    an_cell_valid,
    an_cell_row,
    an_cell_io,
    an_overflow,
    an_empty,
    an_bira_start,
    an_bira_busy,
    an_bira_done,
    an_bira_ok,
    an_new_mask,
    an_bad_mask,
    an_super_mask,
    ch_req,
    ch_write,
    ch_mem,
    ch_wdata,
    ch_ack,
    ch_rdata,
    repair_report,
    repair_status,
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
    ift_rom_fail
);

  parameter integer SHAPE = 0;
  parameter integer NMEM = 1;
  parameter integer MAXS = 1;
  parameter integer REPAIR = 0;
  parameter integer INFIELD = 0;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"
  `include "wm_repair.vh"
  `include "wm_infield.vh"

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
  input cfg_repair;
  input run_start;
  input batch_start;
  input [MAX_MEMS-1:0] batch_mask;
  input abort;
  input hold;
  output batch_done;
  output batch_checked;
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
  input [MAX_MEMS-1:0] ret_bit0;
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
  output an_clear;
  output an_reload;
  output [SEG_MAX_W-1:0] an_seg;
  output an_second;
  input [MAX_GROUPS-1:0] an_tmap_groups;
  input an_has_unused;
  input an_second_ok;
  output [SEG_WR_W-1:0] an_wr_kind;
  input [SEG_MAX_W-1:0] an_wdata;
  output an_spare_pass;
  output an_cell_valid;
  output [MAX_ROW_W-1:0] an_cell_row;
  output [IO_IDX_W-1:0] an_cell_io;
  input an_overflow;
  input an_empty;
  output an_bira_start;
  input an_bira_busy;
  input an_bira_done;
  input an_bira_ok;
  input [MAX_SPARES-1:0] an_new_mask;
  input [MAX_SPARES-1:0] an_bad_mask;
  input [MAX_SPARES-1:0] an_super_mask;
  output ch_req;
  output ch_write;
  output [CMD_IDX_W-1:0] ch_mem;
  output [SEG_MAX_W-1:0] ch_wdata;
  input ch_ack;
  input [SEG_MAX_W-1:0] ch_rdata;
  output repair_report;
  output [RSTAT_W-1:0] repair_status;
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

  localparam integer AW = wm_shape_aw(SHAPE);
  localparam integer IS_ROM = (SHAPE == SHAPE_R32) ? 1 : 0;
  localparam integer HAS_REPAIR = (REPAIR != 0 && IS_ROM == 0) ? 1 : 0;
  localparam integer TRANSPARENT = (INFIELD != 0 && IS_ROM == 0) ? 1 : 0;

  // Fix the order and background of a ROM controller, the register map refuses others
  wire [ORDER_W-1:0] ctrl_order;
  wire [   BG_W-1:0] ctrl_bg;

  generate
    if (IS_ROM != 0) begin : g_rom_cfg
      wire ctrl_unused_cfg = |{cfg_order, cfg_bg};

      assign ctrl_order = ORDER_FAST_ROW;
      assign ctrl_bg    = BG_SOLID;
    end else begin : g_ram_cfg
      assign ctrl_order = cfg_order;
      assign ctrl_bg    = cfg_bg;
    end
  endgenerate

  // Narrow the collar vectors to the cluster
  reg [NMEM-1:0] ctrl_batch_mask;
  reg [NMEM-1:0] ctrl_ret_fail;
  reg [NMEM-1:0] ctrl_ret_bit0;

  always @(*) begin
    ctrl_batch_mask = batch_mask[NMEM-1:0];
    ctrl_ret_fail   = ret_fail[NMEM-1:0];
    ctrl_ret_bit0   = ret_bit0[NMEM-1:0];
  end

  generate
    if (NMEM < MAX_MEMS) begin : g_narrow
      wire ctrl_unused_bits = |{batch_mask[MAX_MEMS-1:NMEM], ret_fail[MAX_MEMS-1:NMEM],
          ret_bit0[MAX_MEMS-1:NMEM]};
    end
  endgenerate

  // In-field batch controls, constant 0 in a build without in-field test
  wire                  ift_go;
  wire                  ift_active;
  wire                  ift_halt;
  wire                  ift_transparent;
  wire [      NMEM-1:0] ift_mask;
  wire                  ift_mode = ift_go | ift_active;

  // Fix the settings of an in-field batch
  wire [    ALGO_W-1:0] run_algo = ift_mode ? ALGO_MATS_PLUS : cfg_algo;
  wire [   ORDER_W-1:0] run_order = ift_mode ? ORDER_FAST_ROW : ctrl_order;
  wire [      BG_W-1:0] run_bg = ift_mode ? BG_SOLID : ctrl_bg;
  wire                  run_stop_at_en = cfg_stop_at_en & ~ift_mode;

  // Fetch port of the engine, served locally for transparent March C-
  wire                  eng_fetch_req;
  wire                  eng_fetch_gnt;
  wire                  eng_fetch_valid;
  wire [    ELEM_W-1:0] eng_fetch_data;

  // March engine
  wire                  eng_fill_stop;
  wire                  lag_ahead;
  wire [           1:0] eng_op;
  wire [        AW-1:0] eng_addr;
  wire                  eng_check;
  wire                  eng_busy;
  wire [           4:0] eng_elem;
  wire [           2:0] eng_last_op;
  wire                  eng_down;
  wire                  eng_stopped;
  wire                  eng_done;
  wire [      NMEM-1:0] eng_mask;
  wire [     CST_W-1:0] eng_state;
  wire                  eng_early;
  wire [MAX_GROUPS-1:0] diag_iosel_group;
  wire [IO_GROUP_W-1:0] diag_iosel_bit;

  // Repair phase controls, idle values where the shape has no spares
  wire                  seq_busy;
  wire                  seq_eng_start;
  wire [      NMEM-1:0] seq_eng_mask;
  wire                  seq_eng_keep;
  wire                  seq_eng_cmd_only;
  wire                  seq_eng_skip_walk;
  wire                  seq_eng_halt;
  wire [MAX_GROUPS-1:0] seq_iosel_group;
  wire [IO_GROUP_W-1:0] seq_iosel_bit;
  wire                  eng_start = batch_start | seq_eng_start | ift_go;

  // Choose the engine's start mask and stop
  wire [      NMEM-1:0] eng_run_mask = seq_busy ? seq_eng_mask : ctrl_batch_mask;
  wire [      NMEM-1:0] eng_batch_mask = ift_go ? ift_mask : eng_run_mask;
  wire                  eng_stop_req = abort | hold | seq_eng_halt | ift_halt;

  wm_march_engine #(
      .SHAPE(SHAPE),
      .NMEM (NMEM),
      .MAXS (MAXS),
      .AW   (AW)
  ) u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_algo       (run_algo),
      .cfg_order      (run_order),
      .cfg_bg         (run_bg),
      .cfg_stop_at_en (run_stop_at_en & ~seq_busy),
      .cfg_pause_shift(cfg_pause_shift),
      .cfg_pause      (cfg_pause),
      .cfg_stop_at    (cfg_stop_at),
      .batch_start    (eng_start),
      .batch_mask     (eng_batch_mask),
      .eng_keep       (seq_eng_keep),
      .eng_cmd_only   (seq_eng_cmd_only),
      .eng_skip_walk  (seq_eng_skip_walk),
      .eng_transparent(ift_transparent),
      .eng_stop_req   (eng_stop_req),
      .eng_fill_stop  (eng_fill_stop),
      .eng_ahead      (lag_ahead),
      .fetch_req      (eng_fetch_req),
      .fetch_addr     (fetch_addr),
      .fetch_gnt      (eng_fetch_gnt),
      .fetch_valid    (eng_fetch_valid),
      .fetch_data     (eng_fetch_data),
      .eng_op         (eng_op),
      .eng_addr       (eng_addr),
      .eng_x          (sp_x),
      .eng_y          (sp_y),
      .eng_check      (eng_check),
      .eng_busy       (eng_busy),
      .eng_status     (eng_state),
      .eng_elem       (eng_elem),
      .eng_last_op    (eng_last_op),
      .eng_down       (eng_down),
      .eng_stopped    (eng_stopped),
      .eng_done       (eng_done),
      .eng_early      (eng_early),
      .eng_list_stop  (list_stop),
      .eng_mask       (eng_mask)
  );

  // Lagging counters
  wire [     4:0] lag_elem;
  wire [     2:0] lag_op;
  wire [  AW-1:0] lag_addr;
  wire [NMEM-1:0] lag_fail_map;
  wire            lag_slot;

  wm_lag #(
      .SHAPE(SHAPE),
      .NMEM (NMEM),
      .MAXS (MAXS),
      .AW   (AW)
  ) u_lag (
      .clk         (clk),
      .rst_n       (rst_n),
      .batch_start (eng_start),
      .cfg_order   (run_order),
      .eng_op      (eng_op),
      .eng_check   (eng_check),
      .eng_elem    (eng_elem),
      .eng_last_op (eng_last_op),
      .eng_down    (eng_down),
      .eng_mask    (eng_mask),
      .ret_fail    (ctrl_ret_fail),
      .lag_elem    (lag_elem),
      .lag_op      (lag_op),
      .lag_addr    (lag_addr),
      .lag_fail_map(lag_fail_map),
      .lag_slot    (lag_slot),
      .lag_ahead   (lag_ahead)
  );

  // Drop a ROM's fails once its batch has ended early
  // A read that a hold drops at the collar returns MISR bits in its slot, and a check behind
  // it compares an incomplete MISR, so either would fail a good ROM. The engine marks the
  // stop early before those slots return.
  wire [NMEM-1:0] ctrl_lag_fail;

  generate
    if (IS_ROM != 0) begin : g_rom_fail
      assign ctrl_lag_fail = lag_fail_map & {NMEM{~eng_early}};
    end else begin : g_ram_fail
      assign ctrl_lag_fail = lag_fail_map;
    end
  endgenerate

  // Diagnosis
  wm_diag #(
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
      .lag_fail_map    (ctrl_lag_fail & {NMEM{~seq_busy & ~ift_active}}),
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
      .iosel_group     (diag_iosel_group),
      .iosel_bit       (diag_iosel_bit)
  );

  // Accumulate the per-memory result
  reg [NMEM-1:0] ctrl_fail_q;
  reg            ctrl_stopped_q;
  reg            ctrl_wrapper_abort_q;

  // The batch start clears the fail map before any read of the batch returns
  always @(posedge clk) begin
    if (batch_start && !eng_busy) ctrl_fail_q <= {NMEM{1'b0}};
    else if (!seq_busy && !ift_active) ctrl_fail_q <= ctrl_fail_q | ctrl_lag_fail;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_stopped_q       <= 1'b0;
      ctrl_wrapper_abort_q <= 1'b0;
    end else begin
      if (run_start) ctrl_stopped_q <= 1'b0;
      else if (eng_stopped) ctrl_stopped_q <= 1'b1;

      if (run_start) ctrl_wrapper_abort_q <= 1'b0;
      else if (hold && (eng_busy || seq_busy || abort)) ctrl_wrapper_abort_q <= 1'b1;
    end
  end

  reg [MAX_MEMS-1:0] ctrl_fail_ext;

  always @(*) begin
    ctrl_fail_ext           = {MAX_MEMS{1'b0}};
    ctrl_fail_ext[NMEM-1:0] = ctrl_fail_q;
  end

  // Repair the failing memories of a checked batch
  wire seq_done;
  wire seq_aborted;
  wire ctrl_checked = eng_done & ~seq_busy & ~ift_active;
  wire ctrl_repair_next;

  generate
    if (HAS_REPAIR != 0) begin : g_repair
      wire seq_lag_fail = |lag_fail_map;

      reg  ctrl_stop_seen_q;

      // Skip the repair phase after an abort in the drain, which the engine no longer sees
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ctrl_stop_seen_q <= 1'b0;
        else if (batch_start) ctrl_stop_seen_q <= 1'b0;
        else if ((abort || hold) && eng_busy && !seq_busy) ctrl_stop_seen_q <= 1'b1;
      end

      assign ctrl_repair_next = cfg_repair & ~eng_early & ~ctrl_stop_seen_q & |ctrl_fail_q;

      wm_repair_seq #(
          .SHAPE(SHAPE),
          .NMEM (NMEM),
          .AW   (AW)
      ) u_seq (
          .clk              (clk),
          .rst_n            (rst_n),
          .run_start        (run_start),
          .seq_go           (ctrl_checked & ctrl_repair_next),
          .seq_fail_map     (ctrl_fail_q),
          .seq_stop_req     (abort | hold),
          .seq_eng_start    (seq_eng_start),
          .seq_eng_mask     (seq_eng_mask),
          .seq_eng_keep     (seq_eng_keep),
          .seq_eng_cmd_only (seq_eng_cmd_only),
          .seq_eng_skip_walk(seq_eng_skip_walk),
          .seq_eng_halt     (seq_eng_halt),
          .seq_iosel_group  (seq_iosel_group),
          .seq_iosel_bit    (seq_iosel_bit),
          .eng_done         (eng_done),
          .lag_fail         (seq_lag_fail),
          .lag_addr         (lag_addr),
          .an_clear         (an_clear),
          .an_reload        (an_reload),
          .an_seg           (an_seg),
          .an_second        (an_second),
          .an_tmap_groups   (an_tmap_groups),
          .an_has_unused    (an_has_unused),
          .an_second_ok     (an_second_ok),
          .an_wr_kind       (an_wr_kind),
          .an_wdata         (an_wdata),
          .an_spare_pass    (an_spare_pass),
          .an_cell_valid    (an_cell_valid),
          .an_cell_row      (an_cell_row),
          .an_cell_io       (an_cell_io),
          .an_overflow      (an_overflow),
          .an_empty         (an_empty),
          .an_bira_start    (an_bira_start),
          .an_bira_busy     (an_bira_busy),
          .an_bira_done     (an_bira_done),
          .an_bira_ok       (an_bira_ok),
          .an_new_mask      (an_new_mask),
          .an_bad_mask      (an_bad_mask),
          .an_super_mask    (an_super_mask),
          .ch_req           (ch_req),
          .ch_write         (ch_write),
          .ch_mem           (ch_mem),
          .ch_wdata         (ch_wdata),
          .ch_ack           (ch_ack),
          .ch_rdata         (ch_rdata),
          .seq_busy         (seq_busy),
          .seq_done         (seq_done),
          .seq_aborted      (seq_aborted),
          .seq_report       (repair_report),
          .seq_status       (repair_status)
      );
    end else begin : g_no_repair
      wire seq_unused = |{cfg_repair, an_tmap_groups, an_has_unused, an_second_ok, an_wdata, an_overflow, an_empty,
          an_bira_busy, an_bira_done, an_bira_ok, an_new_mask, an_bad_mask,
          an_super_mask, ch_ack, ch_rdata};

      assign ctrl_repair_next  = 1'b0;
      assign seq_busy          = 1'b0;
      assign seq_done          = 1'b0;
      assign seq_aborted       = 1'b0;
      assign seq_eng_start     = 1'b0;
      assign seq_eng_mask      = {NMEM{1'b0}};
      assign seq_eng_keep      = 1'b0;
      assign seq_eng_cmd_only  = 1'b0;
      assign seq_eng_skip_walk = 1'b0;
      assign seq_eng_halt      = 1'b0;
      assign seq_iosel_group   = {MAX_GROUPS{1'b1}};
      assign seq_iosel_bit     = {IO_GROUP_W{1'b1}};
      assign an_clear          = 1'b0;
      assign an_reload         = 1'b0;
      assign an_seg            = {SEG_MAX_W{1'b0}};
      assign an_second         = 1'b0;
      assign an_wr_kind        = SEG_WR_RESTORE;
      assign an_spare_pass     = 1'b0;
      assign an_cell_valid     = 1'b0;
      assign an_cell_row       = {MAX_ROW_W{1'b0}};
      assign an_cell_io        = {IO_IDX_W{1'b0}};
      assign an_bira_start     = 1'b0;
      assign ch_req            = 1'b0;
      assign ch_write          = 1'b0;
      assign ch_mem            = {CMD_IDX_W{1'b0}};
      assign ch_wdata          = {SEG_MAX_W{1'b0}};
      assign repair_report     = 1'b0;
      assign repair_status     = {RSTAT_W{1'b0}};
    end
  endgenerate

  // In-field batch
  generate
    if (INFIELD != 0) begin : g_ift
      localparam integer LAST_TEST_ELEM = TMC_ELEMS - 2;
      localparam integer SECOND_HALF_ELEM = TMC_FIRST_TEST + 2;
      localparam [ELEM_IDX_W-1:0] FIRST_TEST = TMC_FIRST_TEST[ELEM_IDX_W-1:0];
      localparam [ELEM_IDX_W-1:0] LAST_TEST = LAST_TEST_ELEM[ELEM_IDX_W-1:0];
      localparam [ELEM_IDX_W-1:0] SECOND_HALF = SECOND_HALF_ELEM[ELEM_IDX_W-1:0];
      localparam [2:0] SINCE_MAX = 3'd7;
      localparam [2:0] DIRTY_LAST = MAXS[2:0] - 1'b1;

      reg       ift_active_q;
      reg       ift_armed_q;
      reg       ift_held_q;
      reg       ift_rom_fail_q;
      reg       ift_wrote_q;
      reg [2:0] ift_since_q;

      // Decode the memory under test
      genvar mem;
      for (mem = 0; mem < NMEM; mem = mem + 1) begin : g_mask
        localparam [CMD_IDX_W-1:0] INDEX = mem;

        assign ift_mask[mem] = ift_mem == INDEX;
      end

      // Hold a stop in the test pass to the end of element 6 or 8
      // Both leave every word original, so the stop waits there. A stop first seen in element
      // 5 or 6 arms the halt at element 7.
      wire ift_in_test = (TRANSPARENT != 0) && eng_elem >= FIRST_TEST && eng_elem <= LAST_TEST;
      wire ift_run_on = ift_in_test & ~(ift_armed_q & eng_elem >= SECOND_HALF);

      // A stop after the last op lets the batch run to its end, so the drain ignores it
      assign ift_halt = ift_active_q & ift_stop & ~ift_run_on & (eng_state != CST_DRAIN);

      // Track the writes of the test pass
      // The window runs to the planned last write, so a hold between two writes still finds it
      // open although the hold keeps the next write from issuing.
      wire ift_write_now = ift_active_q & (eng_op == OP_WRITE);
      wire ift_more_writes = ift_in_test & (eng_state == CST_RUN) & ~ift_halt;
      wire ift_recent = ift_write_now | ift_more_writes | (ift_since_q <= DIRTY_LAST);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ift_active_q   <= 1'b0;
          ift_armed_q    <= 1'b0;
          ift_held_q     <= 1'b0;
          ift_rom_fail_q <= 1'b0;
          ift_wrote_q    <= 1'b0;
          ift_since_q    <= SINCE_MAX;
        end else if (ift_launch) begin
          ift_active_q   <= 1'b1;
          ift_armed_q    <= 1'b0;
          ift_held_q     <= 1'b0;
          ift_rom_fail_q <= 1'b0;
          ift_wrote_q    <= 1'b0;
          ift_since_q    <= SINCE_MAX;
        end else begin
          if (eng_done) ift_active_q <= 1'b0;
          if (ift_active_q && ift_stop && ift_in_test && eng_elem < SECOND_HALF)
            ift_armed_q <= 1'b1;

          // A hold counts only when it comes before the stop, as the first cause decides
          if (ift_active_q && hold && !ift_stop) ift_held_q <= 1'b1;
          if (ift_active_q && |ctrl_lag_fail) ift_rom_fail_q <= 1'b1;

          if (ift_write_now) ift_wrote_q <= 1'b1;
          if (ift_write_now) ift_since_q <= 3'd1;
          else if (ift_since_q != SINCE_MAX) ift_since_q <= ift_since_q + 1'b1;
        end
      end

      // Register each returning read slot for the sequencer
      reg                   ift_ret_valid_q;
      reg  [ELEM_IDX_W-1:0] ift_ret_elem_q;
      reg                   ift_ret_parity_q;
      reg                   ift_ret_bit0_q;
      wire                  ift_slot = (TRANSPARENT != 0) & ift_active_q & lag_slot;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ift_ret_valid_q  <= 1'b0;
          ift_ret_elem_q   <= {ELEM_IDX_W{1'b0}};
          ift_ret_parity_q <= 1'b0;
          ift_ret_bit0_q   <= 1'b0;
        end else begin
          ift_ret_valid_q  <= ift_slot;
          ift_ret_elem_q   <= {ELEM_IDX_W{ift_slot}} & lag_elem;
          ift_ret_parity_q <= ift_slot & |(ctrl_ret_fail & eng_mask);
          ift_ret_bit0_q   <= ift_slot & |(ctrl_ret_bit0 & eng_mask);
        end
      end

      assign ift_go          = ift_launch;
      assign ift_active      = ift_active_q;
      assign ift_transparent = (TRANSPARENT != 0) & ift_active_q;
      assign ift_ret_valid   = ift_ret_valid_q;
      assign ift_ret_elem    = ift_ret_elem_q;
      assign ift_ret_parity  = ift_ret_parity_q;
      assign ift_ret_bit0    = ift_ret_bit0_q;
      assign ift_dirty       = (TRANSPARENT != 0) & (ift_wrote_q | ift_write_now) & ift_recent;
      assign ift_end         = ift_active_q & eng_done;
      assign ift_early       = ift_end & eng_early;
      assign ift_held        = ift_end & eng_early & ift_held_q;
      assign ift_rom_fail    = (IS_ROM != 0) & ift_end & ift_rom_fail_q;

      // Serve transparent March C- from the include, one element per fetch
      // The engine latches the word in the high phase after the fetch edge, when the count has
      // already stepped, so the word of the fetch is the one before the count.
      if (TRANSPARENT != 0) begin : g_tmc
        reg     [       3:0] tmc_count_q;
        reg                  tmc_valid_q;
        reg     [ELEM_W-1:0] tmc_word;
        wire    [       3:0] tmc_index = tmc_count_q - 1'b1;
        wire                 tmc_take = ift_active_q & eng_fetch_req;
        integer              elem;

        always @(*) begin
          tmc_word = TMC_PROGRAM[ELEM_W-1:0];
          for (elem = 0; elem < TMC_ELEMS; elem = elem + 1) begin
            if (tmc_index == elem[3:0]) tmc_word = TMC_PROGRAM[elem*ELEM_W+:ELEM_W];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tmc_count_q <= 4'd0;
            tmc_valid_q <= 1'b0;
          end else begin
            if (ift_launch) tmc_count_q <= 4'd0;
            else if (tmc_take) tmc_count_q <= tmc_count_q + 1'b1;
            tmc_valid_q <= tmc_take;
          end
        end

        assign fetch_req       = eng_fetch_req & ~ift_active_q;
        assign eng_fetch_gnt   = ift_active_q | fetch_gnt;
        assign eng_fetch_valid = ift_active_q ? tmc_valid_q : fetch_valid;
        assign eng_fetch_data  = ift_active_q ? tmc_word : fetch_data;
      end else begin : g_store
        assign fetch_req       = eng_fetch_req;
        assign eng_fetch_gnt   = fetch_gnt;
        assign eng_fetch_valid = fetch_valid;
        assign eng_fetch_data  = fetch_data;
      end
    end else begin : g_no_ift
      wire ift_unused = |{ift_launch, ift_mem, ift_stop, ctrl_ret_bit0, lag_slot};

      assign ift_go          = 1'b0;
      assign ift_active      = 1'b0;
      assign ift_halt        = 1'b0;
      assign ift_transparent = 1'b0;
      assign ift_mask        = {NMEM{1'b0}};
      assign ift_ret_valid   = 1'b0;
      assign ift_ret_elem    = {ELEM_IDX_W{1'b0}};
      assign ift_ret_parity  = 1'b0;
      assign ift_ret_bit0    = 1'b0;
      assign ift_dirty       = 1'b0;
      assign ift_end         = 1'b0;
      assign ift_early       = 1'b0;
      assign ift_held        = 1'b0;
      assign ift_rom_fail    = 1'b0;
      assign fetch_req       = eng_fetch_req;
      assign eng_fetch_gnt   = fetch_gnt;
      assign eng_fetch_valid = fetch_valid;
      assign eng_fetch_data  = fetch_data;
    end
  endgenerate

  // Form the I/O select from its group and bit halves
  wire    [MAX_GROUPS-1:0] ctrl_iosel_group = diag_iosel_group & seq_iosel_group;
  wire    [IO_GROUP_W-1:0] ctrl_iosel_bit = diag_iosel_bit & seq_iosel_bit;
  reg     [    MAX_DW-1:0] ctrl_iosel;
  integer                  io;

  always @(*) begin
    for (io = 0; io < MAX_DW; io = io + 1) begin
      ctrl_iosel[io] = ctrl_iosel_group[io/IO_GROUP_W] & ctrl_iosel_bit[io%IO_GROUP_W];
    end
  end

  // Drive the spine and status
  reg [MAX_AW-1:0] ctrl_addr_ext;

  always @(*) begin
    ctrl_addr_ext         = {MAX_AW{1'b0}};
    ctrl_addr_ext[AW-1:0] = eng_addr;
  end

  assign sp_op         = eng_op;
  assign sp_addr       = ctrl_addr_ext;
  assign batch_done    = (ctrl_checked & ~ctrl_repair_next) | seq_done;
  assign batch_checked = ctrl_checked & ctrl_repair_next;
  assign batch_fail    = ctrl_fail_ext & {MAX_MEMS{~ift_active}};
  assign batch_early   = (eng_early | seq_aborted) & ~ift_active;
  assign busy          = eng_busy | seq_busy;
  assign state         = seq_busy ? CST_REPAIR : eng_state;
  assign element       = eng_elem;
  assign wrapper_abort = ctrl_wrapper_abort_q;
  assign diag_stopped  = ctrl_stopped_q;
  assign iosel         = ctrl_iosel;
  assign fail_evt      = ctrl_checked & |ctrl_fail_q;

endmodule
