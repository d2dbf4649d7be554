// March element engine

module wm_march_engine #(
    parameter integer SHAPE = 0,
    parameter integer NMEM  = 1,
    parameter integer MAXS  = 1,
    parameter integer AW    = 11
) (
    input             clk,
    input             rst_n,
    input  [     5:0] cfg_algo,
    input  [     1:0] cfg_order,
    input  [     1:0] cfg_bg,
    input             cfg_stop_at_en,
    input  [     3:0] cfg_pause_shift,
    input  [    15:0] cfg_pause,
    input  [    18:0] cfg_stop_at,
    input             batch_start,
    input  [NMEM-1:0] batch_mask,
    input             eng_keep,
    input             eng_cmd_only,
    input             eng_skip_walk,
    input             eng_transparent,
    input             eng_stop_req,
    input             eng_fill_stop,
    input             eng_ahead,
    output            fetch_req,
    output [     5:0] fetch_addr,
    input             fetch_gnt,
    input             fetch_valid,
    input  [    19:0] fetch_data,
    output [     1:0] eng_op,
    output [  AW-1:0] eng_addr,
    output            eng_x,
    output            eng_y,
    output            eng_check,
    output            eng_busy,
    output [     2:0] eng_status,
    output [     4:0] eng_elem,
    output [     2:0] eng_last_op,
    output            eng_down,
    output            eng_stopped,
    output            eng_done,
    output            eng_early,
    output            eng_list_stop,
    output [NMEM-1:0] eng_mask
);

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"

  localparam integer IS_ROM = (SHAPE == SHAPE_R32) ? 1 : 0;
  localparam integer LATENCY = MAXS + 3;
  localparam integer CNT_W = 3;
  localparam integer STATE_W = 4;
  localparam integer CUR_W = 16;
  localparam integer PRE_W = 15;
  localparam integer OPS_W = 2 * ELEM_MAX_OPS;
  localparam integer CUR_LAST_LSB = 12;
  localparam integer CUR_DOWN_BIT = 15;
  localparam integer WALK_W = 4;

  localparam [STATE_W-1:0] ENG_IDLE = 4'd0;
  localparam [STATE_W-1:0] ENG_SETUP = 4'd1;
  localparam [STATE_W-1:0] ENG_RUN = 4'd2;
  localparam [STATE_W-1:0] ENG_PAUSE = 4'd3;
  localparam [STATE_W-1:0] ENG_WAIT = 4'd4;
  localparam [STATE_W-1:0] ENG_DRAIN = 4'd5;
  localparam [STATE_W-1:0] ENG_RELEASE = 4'd6;
  localparam [STATE_W-1:0] ENG_SETTLE = 4'd7;
  localparam [STATE_W-1:0] ENG_STOPPING = 4'd8;
  localparam [STATE_W-1:0] ENG_STOPPED = 4'd9;
  localparam [STATE_W-1:0] ENG_CHECK = 4'd10;
  localparam [STATE_W-1:0] ENG_SCAN = 4'd11;

  localparam [CNT_W-1:0] DRAIN_LAST = LATENCY[CNT_W-1:0] - 1'b1;
  localparam [CNT_W-1:0] SETTLE_LAST = MAXS[CNT_W-1:0];
  localparam [AW-1:0] WALK_END = NMEM[AW-1:0];

  // First fetch address of each built-in program
  localparam [FETCH_ADDR_W-1:0] ROM_BASE_MATS_PLUS = 6'd0;
  localparam [FETCH_ADDR_W-1:0] ROM_BASE_MARCH_CM = 6'd3;
  localparam [FETCH_ADDR_W-1:0] ROM_BASE_MARCH_SS = 6'd9;
  localparam [FETCH_ADDR_W-1:0] ROM_BASE_MARCH_SSR = 6'd15;
  localparam [FETCH_ADDR_W-1:0] ROM_BASE_ROM_READ = 6'd24;
  localparam integer STORE_LAST = (1 << ALGO_STORE_BIT) + PROG_WORDS - 1;
  localparam [FETCH_ADDR_W-1:0] STORE_LAST_ADDR = STORE_LAST[FETCH_ADDR_W-1:0];

  reg [STATE_W-1:0] eng_state_q;
  reg [STATE_W-1:0] eng_state_d;
  reg [CNT_W-1:0] eng_cnt_q;
  reg [CNT_W-1:0] eng_cnt_d;
  reg [FETCH_ADDR_W-1:0] eng_fetch_ptr_q;
  reg eng_fetch_wait_q;
  reg eng_fetch_store_end_q;
  reg eng_fetch_end_q;
  reg eng_next_valid_q;
  reg eng_next_final_q;
  reg eng_cur_final_q;
  reg [OP_IDX_W-1:0] eng_op_idx_q;
  reg [ELEM_IDX_W-1:0] eng_elem_q;
  reg [1:0] eng_op_q;
  reg [AW-1:0] eng_addr_q;
  reg eng_x_q;
  reg eng_y_q;
  reg eng_done_q;
  reg eng_early_q;
  reg eng_list_stop_q;
  reg eng_check_q;
  wire [ELEM_W-1:0] eng_next_q;
  wire [CUR_W-1:0] eng_cur_q;
  wire [PRE_W-1:0] eng_pre_q;
  wire [AW-1:0] eng_count_q;

  wire eng_in_idle = eng_state_q == ENG_IDLE;
  wire eng_in_setup = eng_state_q == ENG_SETUP;
  wire eng_in_run = eng_state_q == ENG_RUN;
  wire eng_in_pause = (IS_ROM == 0) && (eng_state_q == ENG_PAUSE);
  wire eng_in_wait = eng_state_q == ENG_WAIT;
  wire eng_in_release = eng_state_q == ENG_RELEASE;
  wire eng_in_stopped = eng_state_q == ENG_STOPPED;
  wire eng_in_check = (IS_ROM != 0) && (eng_state_q == ENG_CHECK);
  wire eng_in_scan = (IS_ROM == 0) && (eng_state_q == ENG_SCAN);
  wire eng_active = eng_in_setup | eng_in_run | eng_in_pause | eng_in_wait | eng_in_check;
  wire eng_abortable = eng_active | (eng_state_q == ENG_STOPPING) | eng_in_stopped;
  wire eng_start = batch_start & eng_in_idle;

  // Latch the batch mask
  wire [NMEM-1:0] eng_mask_q;

  wm_gated_reg #(
      .WIDTH    (NMEM),
      .HAS_RESET(0)
  ) u_mask (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (eng_start),
      .d    (batch_mask),
      .q    (eng_mask_q)
  );

  // Decode the current element
  wire [   OPS_W-1:0] eng_cur_ops = eng_cur_q[OPS_W-1:0];
  wire [OP_IDX_W-1:0] eng_cur_last = eng_cur_q[CUR_LAST_LSB+:OP_IDX_W];
  wire                eng_cur_down = eng_cur_q[CUR_DOWN_BIT];
  reg                 eng_cur_write;
  reg                 eng_cur_invert;

  always @(*) begin
    case (eng_op_idx_q)
      3'd0:    {eng_cur_write, eng_cur_invert} = eng_cur_ops[1:0];
      3'd1:    {eng_cur_write, eng_cur_invert} = eng_cur_ops[3:2];
      3'd2:    {eng_cur_write, eng_cur_invert} = eng_cur_ops[5:4];
      3'd3:    {eng_cur_write, eng_cur_invert} = eng_cur_ops[7:6];
      3'd4:    {eng_cur_write, eng_cur_invert} = eng_cur_ops[9:8];
      3'd5:    {eng_cur_write, eng_cur_invert} = eng_cur_ops[11:10];
      default: {eng_cur_write, eng_cur_invert} = 2'b00;
    endcase

    // Drop the write path of a ROM controller
    if (IS_ROM != 0) {eng_cur_write, eng_cur_invert} = 2'b00;
  end

  wire          eng_last_op_hit = eng_op_idx_q == eng_cur_last;
  wire          eng_last_addr_hit = eng_count_q == {AW{~eng_cur_down}};

  // Map the count to the address and class values
  wire [AW-1:0] eng_map_addr;

  wm_addr_gen #(
      .SHAPE(SHAPE),
      .AW   (AW)
  ) u_addr_gen (
      .ag_count(eng_count_q),
      .ag_order(cfg_order),
      .ag_addr (eng_map_addr)
  );

  reg [MAX_AW-1:0] eng_map_addr_ext;
  reg [       1:0] eng_colsel_unused;
  reg              eng_row_bit;
  reg              eng_col_bit;
  reg              eng_x_d;
  reg              eng_y_d;

  always @(*) begin
    eng_map_addr_ext                 = {MAX_AW{1'b0}};
    eng_map_addr_ext[AW-1:0]         = eng_map_addr;
    {eng_colsel_unused, eng_col_bit} = wm_shape_colsel(SHAPE, eng_map_addr_ext);
    eng_row_bit                      = wm_shape_row_parity(SHAPE, eng_map_addr_ext);
    case (cfg_bg)
      BG_SOLID: begin
        eng_x_d = 1'b0;
        eng_y_d = 1'b0;
      end
      BG_CHECKER: begin
        eng_x_d = eng_row_bit ^ eng_col_bit;
        eng_y_d = ~(eng_row_bit ^ eng_col_bit);
      end
      BG_ROW_STRIPE: begin
        eng_x_d = eng_row_bit;
        eng_y_d = eng_row_bit;
      end
      default: begin
        eng_x_d = eng_col_bit;
        eng_y_d = ~eng_col_bit;
      end
    endcase
    eng_x_d = eng_x_d ^ eng_cur_invert;
    eng_y_d = eng_y_d ^ eng_cur_invert;

    // Drop the background of a ROM controller, whose reads compare nothing
    if (IS_ROM != 0) begin
      eng_x_d = 1'b0;
      eng_y_d = 1'b0;
    end
  end

  // Compare against the stop point
  wire eng_stop_match = cfg_stop_at_en
      && eng_elem_q == cfg_stop_at[DIAG_ELEM_LSB+:ELEM_IDX_W]
      && eng_op_idx_q == cfg_stop_at[DIAG_OP_LSB+:OP_IDX_W]
      && eng_map_addr_ext == cfg_stop_at[DIAG_ADDR_LSB+:MAX_AW];

  // Count pause cycles
  reg [PRE_W-1:0] eng_pre_mask;
  integer bit_idx;

  always @(*) begin
    for (bit_idx = 0; bit_idx < PRE_W; bit_idx = bit_idx + 1) begin
      eng_pre_mask[bit_idx] = bit_idx < cfg_pause_shift;
    end
  end

  wire eng_pre_done = &(eng_pre_q | ~eng_pre_mask);
  wire eng_pause_end = (eng_cur_q == {CUR_W{1'b0}}) | ((eng_cur_q == {{(CUR_W - 1) {1'b0}}, 1'b1}) & eng_pre_done);

  // Decode the prefetched element
  // ROM read has no pause element, so a ROM controller drops its pause state and counters.
  wire eng_next_pause = (IS_ROM == 0) & eng_next_q[ELEM_PAUSE_BIT];
  wire [ELEM_COUNT_W-1:0] eng_next_count = eng_next_q[ELEM_COUNT_W-1:0];
  wire [ELEM_NOPS_W-1:0] eng_next_nops = eng_next_q[ELEM_NOPS_LSB+:ELEM_NOPS_W];
  reg [OP_IDX_W-1:0] eng_next_last;
  reg [CUR_W-1:0] eng_next_cur;

  always @(*) begin
    case (eng_next_nops)
      3'd0, 3'd1: eng_next_last = 3'd0;
      3'd7:       eng_next_last = 3'd5;
      default:    eng_next_last = eng_next_nops - 3'd1;
    endcase
    if (eng_next_pause) begin
      eng_next_cur = (eng_next_count == {ELEM_COUNT_W{1'b0}}) ? cfg_pause : eng_next_count;
    end else begin
      eng_next_cur = {eng_next_q[ELEM_DOWN_BIT], eng_next_last, eng_next_q[OPS_W-1:0]};
    end
  end

  // Tell whether an op can still follow
  wire eng_quiet = (IS_ROM == 0) & (eng_in_pause | eng_in_wait);
  wire eng_more_ops = eng_next_valid_q & ~eng_next_pause;
  wire eng_rest_quiet = (eng_in_pause & eng_cur_final_q) | (eng_next_valid_q & eng_next_pause & eng_next_final_q);
  wire eng_rest_known = eng_more_ops | eng_rest_quiet;
  wire eng_scan_skip = eng_in_scan & eng_next_valid_q & ~eng_rest_known;

  // Decide the events of this cycle
  // A fill comes straight from the return register, so the op after it is already an IDLE.
  wire eng_stop_now = eng_stop_req & eng_abortable;
  wire eng_fill_now = eng_fill_stop & eng_active;
  wire eng_quiet_stop = eng_stop_now & eng_quiet & ~eng_fill_now;

  // A hold drops an op still ahead of the farthest collar, so a stop then ends the batch early.
  // A stop in a pause or fetch wait that cannot yet tell whether ops follow moves to the scan
  // state, which reads on through the program without issuing until it meets a normal element
  // or the last one.
  wire eng_quiet_early = eng_quiet_stop & (eng_ahead | eng_more_ops);
  wire eng_scan_go = eng_quiet_stop & ~eng_ahead & ~eng_rest_known;
  wire eng_scan_early = eng_in_scan & eng_more_ops;
  wire eng_stop_late = eng_stop_req & (eng_state_q == ENG_DRAIN) & eng_ahead;

  // A command-only batch issues none of the algorithm, so a stop that finds it past its
  // commands still ends it early.
  wire eng_cmd_stop = eng_stop_req & eng_cmd_only & ~eng_in_idle;
  wire eng_halt = eng_stop_now | eng_fill_now;
  wire eng_issue = eng_in_run & ~eng_halt;
  wire eng_stop_hit = eng_issue & eng_stop_match;
  wire eng_run_end = eng_issue & ~eng_stop_match & eng_last_op_hit & eng_last_addr_hit;
  wire eng_pause_done = eng_in_pause & ~eng_halt & eng_pause_end;
  wire eng_elem_end = eng_run_end | eng_pause_done;
  wire eng_walk_end = eng_count_q == WALK_END;
  wire eng_walking = eng_in_setup & ~eng_walk_end;
  wire eng_cmd_end = eng_in_setup & eng_walk_end & eng_cmd_only;
  wire eng_advance = ~eng_halt
      & ((eng_elem_end & ~eng_cur_final_q) | eng_in_wait | (eng_in_setup & eng_walk_end & ~eng_cmd_only));
  wire eng_load = eng_advance & eng_next_valid_q;
  wire eng_load_run = eng_load & ~eng_next_pause;

  // Step the state
  always @(*) begin
    eng_state_d = eng_state_q;
    eng_cnt_d   = eng_cnt_q;
    case (eng_state_q)
      ENG_IDLE: begin
        if (batch_start) eng_state_d = ENG_SETUP;
      end
      ENG_SETUP, ENG_RUN, ENG_PAUSE, ENG_WAIT: begin
        if (eng_halt || (eng_elem_end && eng_cur_final_q)) begin
          if (IS_ROM != 0 && !eng_halt) eng_state_d = ENG_CHECK;
          else if (eng_scan_go) eng_state_d = ENG_SCAN;
          else eng_state_d = ENG_DRAIN;
          eng_cnt_d = {CNT_W{1'b0}};
        end else if (eng_cmd_end) begin
          eng_state_d = eng_keep ? ENG_SETTLE : ENG_RELEASE;
          eng_cnt_d   = {CNT_W{1'b0}};
        end else if (eng_stop_hit) begin
          eng_state_d = ENG_STOPPING;
          eng_cnt_d   = {CNT_W{1'b0}};
        end else if (eng_advance) begin
          if (!eng_next_valid_q) eng_state_d = ENG_WAIT;
          else if (eng_next_pause) eng_state_d = ENG_PAUSE;
          else eng_state_d = ENG_RUN;
        end
      end
      ENG_DRAIN: begin
        if (eng_cnt_q == DRAIN_LAST) begin
          eng_state_d = eng_keep ? ENG_SETTLE : ENG_RELEASE;
          eng_cnt_d   = {CNT_W{1'b0}};
        end else begin
          eng_cnt_d = eng_cnt_q + 1'b1;
        end
      end
      ENG_SCAN: begin
        if (eng_rest_known) begin
          eng_state_d = ENG_DRAIN;
          eng_cnt_d   = {CNT_W{1'b0}};
        end
      end
      ENG_RELEASE: begin
        eng_state_d = ENG_SETTLE;
        eng_cnt_d   = {CNT_W{1'b0}};
      end
      ENG_SETTLE: begin
        if (eng_cnt_q == SETTLE_LAST) eng_state_d = ENG_IDLE;
        else eng_cnt_d = eng_cnt_q + 1'b1;
      end
      ENG_STOPPING: begin
        if (eng_stop_now) begin
          eng_state_d = ENG_DRAIN;
          eng_cnt_d   = {CNT_W{1'b0}};
        end else if (eng_cnt_q == DRAIN_LAST) begin
          eng_state_d = ENG_STOPPED;
        end else begin
          eng_cnt_d = eng_cnt_q + 1'b1;
        end
      end
      ENG_STOPPED: begin
        if (eng_stop_now) begin
          eng_state_d = ENG_DRAIN;
          eng_cnt_d   = {CNT_W{1'b0}};
        end
      end
      default: eng_state_d = ENG_IDLE;
    endcase

    // Drain after the signature check, or after a stop that took its place
    if (eng_in_check) begin
      eng_state_d = ENG_DRAIN;
      eng_cnt_d   = {CNT_W{1'b0}};
    end
  end

  // Build the next op word
  reg  [MAX_MEMS-1:0] eng_walk_mask;
  wire [  WALK_W-1:0] eng_walk_idx = eng_count_q[WALK_W-1:0];
  reg  [         1:0] eng_op_d;
  reg  [      AW-1:0] eng_cmd_addr;

  always @(*) begin
    eng_walk_mask = {MAX_MEMS{1'b0}};
    eng_walk_mask[NMEM-1:0] = eng_mask_q;

    eng_cmd_addr = {AW{1'b0}};
    eng_cmd_addr[CMD_LSB+:CMD_W] = eng_in_release ? CMD_RELEASE_ALL :
        (eng_transparent ? CMD_TRANSPARENT : CMD_ENABLE);
    eng_cmd_addr[CMD_IDX_W-1:0] = eng_walk_idx;

    eng_op_d = OP_IDLE;
    if (eng_issue) eng_op_d = eng_cur_write ? OP_WRITE : OP_READ;
    else if (eng_walking && !eng_halt && eng_walk_mask[eng_walk_idx]) eng_op_d = OP_CMD;
    else if (eng_in_release) eng_op_d = OP_CMD;
    else if (eng_in_check && !eng_halt) eng_op_d = OP_CMD;

    // Send the signature check after the last read
    if (eng_in_check) eng_cmd_addr[CMD_LSB+:CMD_W] = CMD_SIGCHECK;
  end

  wire [AW-1:0] eng_addr_d = eng_in_run ? eng_map_addr : eng_cmd_addr;

  // Step the address count
  reg           eng_count_en;
  reg  [AW-1:0] eng_count_d;

  always @(*) begin
    eng_count_en = 1'b0;
    eng_count_d  = eng_count_q + 1'b1;
    if (eng_start) begin
      eng_count_en = 1'b1;
      eng_count_d  = eng_skip_walk ? WALK_END : {AW{1'b0}};
    end else if (eng_walking) begin
      eng_count_en = 1'b1;
    end else if (eng_load_run) begin
      eng_count_en = 1'b1;
      eng_count_d  = {AW{eng_next_q[ELEM_DOWN_BIT]}};
    end else if (eng_issue && eng_last_op_hit && !eng_last_addr_hit) begin
      eng_count_en = 1'b1;
      if (eng_cur_down) eng_count_d = eng_count_q - 1'b1;
    end
  end

  wm_gated_reg #(
      .WIDTH    (AW),
      .HAS_RESET(0)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (eng_count_en),
      .d    (eng_count_d),
      .q    (eng_count_q)
  );

  // Hold the current element, or the remaining pause count
  wire eng_pause_tick = eng_in_pause & eng_pre_done;

  wm_gated_reg #(
      .WIDTH    (CUR_W),
      .HAS_RESET(1)
  ) u_cur (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (eng_load | eng_pause_tick),
      .d    ((eng_load || IS_ROM != 0) ? eng_next_cur : eng_cur_q - 1'b1),
      .q    (eng_cur_q)
  );

  wm_gated_reg #(
      .WIDTH    (PRE_W),
      .HAS_RESET(1)
  ) u_pre (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (eng_load | eng_in_pause),
      .d    ((eng_load || eng_pre_done) ? {PRE_W{1'b0}} : eng_pre_q + 1'b1),
      .q    (eng_pre_q)
  );

  // Prefetch the next element
  wire eng_fetch_req = (eng_active | eng_in_scan) & ~eng_cmd_only & ~eng_next_valid_q &
      ~eng_fetch_wait_q & ~eng_fetch_end_q;
  wire eng_fetch_take = eng_fetch_req & fetch_gnt;
  wire eng_from_store = (IS_ROM == 0) & cfg_algo[ALGO_STORE_BIT];
  wire eng_fetch_final = fetch_data[ELEM_LAST_BIT] | eng_fetch_store_end_q;
  reg [FETCH_ADDR_W-1:0] eng_fetch_base;

  always @(*) begin
    case (cfg_algo[1:0])
      2'd0:    eng_fetch_base = ROM_BASE_MATS_PLUS;
      2'd1:    eng_fetch_base = ROM_BASE_MARCH_CM;
      2'd2:    eng_fetch_base = ROM_BASE_MARCH_SS;
      default: eng_fetch_base = ROM_BASE_MARCH_SSR;
    endcase
    if (cfg_algo[ALGO_STORE_BIT]) eng_fetch_base = cfg_algo;

    // A ROM controller runs ROM read only, the register map refuses every other ALGO
    if (IS_ROM != 0) eng_fetch_base = ROM_BASE_ROM_READ;
  end

  // Latch the fetched element in the high phase after the grant edge, when the program
  // store's read register loads it. That register holds until the next grant, and this
  // engine asks again only after the element has moved on.
  wm_latch_reg #(
      .WIDTH(ELEM_W)
  ) u_next (
      .clk(clk),
      .en (eng_fetch_take),
      .d  (fetch_data),
      .q  (eng_next_q)
  );

  // Register control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q           <= ENG_IDLE;
      eng_cnt_q             <= {CNT_W{1'b0}};
      eng_fetch_wait_q      <= 1'b0;
      eng_fetch_end_q       <= 1'b0;
      eng_next_valid_q      <= 1'b0;
      eng_elem_q            <= {ELEM_IDX_W{1'b0}};
      eng_op_q              <= OP_IDLE;
      eng_done_q            <= 1'b0;
      eng_early_q           <= 1'b0;
      eng_list_stop_q       <= 1'b0;
      eng_check_q           <= 1'b0;
      eng_fetch_ptr_q       <= {FETCH_ADDR_W{1'b0}};
      eng_fetch_store_end_q <= 1'b0;
      eng_next_final_q      <= 1'b0;
      eng_cur_final_q       <= 1'b0;
      eng_op_idx_q          <= {OP_IDX_W{1'b0}};
    end else begin
      eng_state_q <= eng_state_d;
      eng_cnt_q   <= eng_cnt_d;

      // fetch
      if (eng_start) eng_fetch_ptr_q <= eng_fetch_base;
      else if (eng_fetch_take) eng_fetch_ptr_q <= eng_fetch_ptr_q + 1'b1;
      if (eng_start) begin
        eng_fetch_end_q  <= 1'b0;
        eng_next_valid_q <= 1'b0;
      end else begin
        if (fetch_valid) begin
          eng_next_valid_q <= 1'b1;
          eng_fetch_end_q  <= eng_fetch_final;
        end else if (eng_load || eng_scan_skip) begin
          eng_next_valid_q <= 1'b0;
        end
      end
      if (eng_fetch_take) eng_fetch_wait_q <= 1'b1;
      else if (fetch_valid) eng_fetch_wait_q <= 1'b0;
      if (eng_fetch_take && !eng_start)
        eng_fetch_store_end_q <= eng_from_store && eng_fetch_ptr_q == STORE_LAST_ADDR;
      if (fetch_valid && !eng_start) eng_next_final_q <= eng_fetch_final;
      if (eng_load) eng_cur_final_q <= eng_next_final_q;

      // op index
      if (eng_load) eng_op_idx_q <= {OP_IDX_W{1'b0}};
      else if (eng_issue) eng_op_idx_q <= eng_last_op_hit ? {OP_IDX_W{1'b0}} : eng_op_idx_q + 1'b1;

      // element sequence
      if (eng_start) eng_elem_q <= {ELEM_IDX_W{1'b0}};
      else if (eng_elem_end) eng_elem_q <= eng_elem_q + 1'b1;

      // issue register
      eng_op_q    <= eng_op_d;
      eng_check_q <= eng_in_check && !eng_halt;

      // batch outcome
      eng_done_q  <= eng_state_q == ENG_SETTLE && eng_cnt_q == SETTLE_LAST;
      if (eng_start) begin
        eng_early_q     <= 1'b0;
        eng_list_stop_q <= 1'b0;
      end else begin
        if ((eng_halt && !eng_quiet_stop) || eng_quiet_early || eng_scan_early || eng_stop_hit ||
            eng_stop_late || eng_cmd_stop)
          eng_early_q <= 1'b1;
        if (eng_fill_stop && !eng_in_idle) begin
          eng_early_q     <= 1'b1;
          eng_list_stop_q <= 1'b1;
        end
      end
    end
  end

  // Register the issue data
  always @(posedge clk) begin
    eng_addr_q <= eng_addr_d;
    eng_x_q    <= eng_x_d;
    eng_y_q    <= eng_y_d;
  end

  // Map the internal state to the status code
  reg [CST_W-1:0] eng_status_code;

  always @(*) begin
    case (eng_state_q)
      ENG_IDLE:          eng_status_code = CST_IDLE;
      ENG_SETUP:         eng_status_code = CST_SETUP;
      ENG_RUN, ENG_WAIT: eng_status_code = CST_RUN;
      ENG_PAUSE:         eng_status_code = CST_PAUSE;
      ENG_STOPPED:       eng_status_code = CST_STOPPED;
      default:           eng_status_code = CST_DRAIN;
    endcase
  end

  assign fetch_req     = eng_fetch_req;
  assign fetch_addr    = eng_fetch_ptr_q;
  assign eng_op        = eng_op_q;
  assign eng_addr      = eng_addr_q;
  assign eng_x         = (IS_ROM == 0) & eng_x_q;
  assign eng_y         = (IS_ROM == 0) & eng_y_q;
  assign eng_check     = (IS_ROM != 0) & eng_check_q;
  assign eng_busy      = ~eng_in_idle;
  assign eng_status    = eng_status_code;
  assign eng_elem      = eng_elem_q;
  assign eng_last_op   = eng_cur_last;
  assign eng_down      = eng_cur_down;
  assign eng_stopped   = eng_in_stopped;
  assign eng_done      = eng_done_q;
  assign eng_early     = eng_early_q;
  assign eng_list_stop = eng_list_stop_q;
  assign eng_mask      = eng_mask_q;

endmodule
