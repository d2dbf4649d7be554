// Functional coverage

`ifdef WM_COVERAGE

// Register side, bound into the register map
module wm_cover_regs #(
    parameter integer NC = 4,
    parameter [7:0] CL_SHAPE = 8'h90,
    parameter [19:0] CL_MEMS = 20'h84108
) (
    input logic        clk,
    input logic        rst_n,
    input logic        run_start,
    input logic [63:0] run_sel,
    input logic [67:0] ctrl_cfg,
    input logic        acc_read,
    input logic [ 9:0] acc_addr,
    input logic [31:0] rdata,
    input logic        acc_err,
    input logic        start_refused,
    input logic [ 2:0] start_reason,
    input logic [ 3:0] algo_bad,
    input logic [ 3:0] run_abort,
    input logic [ 3:0] sched_busy,
    input logic [ 3:0] diag_stopped,
    input logic [75:0] stop_at,
    input logic [ 7:0] readout_window
);

`include "wm_shapes.vh"
`include "wm_cluster.vh"
`include "wm_opcodes.vh"
`include "wm_regmap.vh"

  localparam int CFG_STRIDE = CFG_W;

  typedef enum int {
    KIND_MATS = 0,
    KIND_MARCH_C = 1,
    KIND_MARCH_SS = 2,
    KIND_MARCH_SSR = 3,
    KIND_PROGRAM = 4
  } algo_kind_t;

  // Algorithm, shape, address order and background of every started controller
  covergroup cg_run with function sample (int algo, int shape, int order, int background);
    cp_algo: coverpoint algo {
      bins mats = {KIND_MATS};
      bins march_c = {KIND_MARCH_C};
      bins march_ss = {KIND_MARCH_SS};
      bins march_ssr = {KIND_MARCH_SSR};
      bins user_program = {KIND_PROGRAM};
    }
    cp_shape: coverpoint shape {
      bins s72 = {SHAPE_S72};
      bins t128 = {SHAPE_T128};
      bins s32 = {SHAPE_S32};
    }
    cp_order: coverpoint order {
      bins fast_row = {0};
      bins fast_col = {1};
      bins complement = {2};
    }
    cp_background: coverpoint background {
      bins solid = {0};
      bins checkerboard = {1};
      bins row_stripe = {2};
      bins col_stripe = {3};
    }
    x_run: cross cp_algo, cp_shape, cp_order, cp_background;
  endgroup

  // Repair outcome read from REPAIR_STATUS
  covergroup cg_repair with function sample (int outcome, int shape);
    cp_outcome: coverpoint outcome {
      bins repaired = {1};
      bins overflow = {2};
      bins no_cover = {3};
      bins verify_fail = {4};
      bins not_reproduced = {5};
      bins aborted = {6};
    }
    cp_shape: coverpoint shape {
      bins s72 = {SHAPE_S72};
      bins t128 = {SHAPE_T128};
    }
    x_outcome: cross cp_outcome, cp_shape;
  endgroup

  // Fuse error flags read from FUSE_STATUS
  covergroup cg_fuse_error with function sample (int kind);
    cp_kind: coverpoint kind {
      bins no_room = {FSTAT_NO_ROOM_BIT};
      bins verify_err = {FSTAT_VERIFY_ERR_BIT};
      bins bad_index = {FSTAT_BAD_INDEX_BIT};
      bins skipped = {FSTAT_SKIPPED_BIT};
    }
  endgroup

  typedef enum int {
    ROM_PASS = 0,
    ROM_FAIL = 1,
    ROM_ABORTED = 2,
    ROM_ABORT_MID_RUN = 3,
    ROM_STOP_UP = 4,
    ROM_STOP_DOWN = 5,
    ROM_READOUT = 6
  } rom_event_t;

  typedef enum int {
    REFUSE_ALGO = 0,
    REFUSE_PROGRAM = 1,
    REFUSE_ORDER = 2,
    REFUSE_BACKGROUND = 3,
    REFUSE_ROM_READ_ON_RAM = 4
  } rom_refusal_t;

  // ROM results and diagnosis as software sees them
  // A ROM read produces no fail of its own, so a ROM FAIL always comes from the signature check.
  covergroup cg_rom_run with function sample (int kind);
    cp_kind: coverpoint kind {
      bins pass = {ROM_PASS};
      bins fail_by_check = {ROM_FAIL};
      bins aborted = {ROM_ABORTED};
      bins abort_mid_run = {ROM_ABORT_MID_RUN};
      bins stop_at_up_read = {ROM_STOP_UP};
      bins stop_at_down_read = {ROM_STOP_DOWN};
      bins misr_readout = {ROM_READOUT};
    }
  endgroup

  // Starts refused for a ROM setting, on the ROM controller or on an SRAM controller
  covergroup cg_rom_refusal with function sample (int kind);
    cp_kind: coverpoint kind {
      bins other_algo = {REFUSE_ALGO};
      bins user_program = {REFUSE_PROGRAM};
      bins order = {REFUSE_ORDER};
      bins background = {REFUSE_BACKGROUND};
      bins rom_read_on_sram = {REFUSE_ROM_READ_ON_RAM};
    }
  endgroup

  cg_run cov_run = new;
  cg_repair cov_repair = new;
  cg_fuse_error cov_fuse_error = new;
  cg_rom_run cov_rom_run = new;
  cg_rom_refusal cov_rom_refusal = new;

  function automatic int algo_kind(int algo);
    if (algo < 4) return algo;
    return KIND_PROGRAM;
  endfunction

  function automatic bit cluster_selected(int cluster);
    int first;
    int count;
    first = wm_cl_first(CL_MEMS, cluster);
    count = wm_cl_mems(CL_MEMS, cluster);
    for (int m = 0; m < count; m++) if (run_sel[first+m]) return 1'b1;
    return 1'b0;
  endfunction

  // Sample every SRAM controller with a selected memory at an accepted start
  // ROM controllers run ROM read only and are counted by cg_rom_run, so they stay out of the
  // algorithm bins, where ALGO 4 would count as a user program.
  always @(posedge clk) begin
    if (rst_n && run_start) begin
      for (int c = 0; c < NC; c++) begin
        logic [CFG_W-1:0] cfg;
        cfg = ctrl_cfg[c*CFG_STRIDE+:CFG_W];
        if (cluster_selected(c) && wm_cl_shape(CL_SHAPE, c) != SHAPE_R32)
          cov_run.sample(algo_kind(int'(cfg[CFG_ALGO_LSB+:6])), wm_cl_shape(CL_SHAPE, c),
                         int'(cfg[CFG_ORDER_LSB+:2]), int'(cfg[CFG_BG_LSB+:2]));
      end
    end
  end

  // Sample status reads as the requester sees them
  always @(posedge clk) begin
    if (rst_n && acc_read && !acc_err) begin
      if (acc_addr == REG_FUSE_STATUS) begin
        for (int k = FSTAT_NO_ROOM_BIT; k <= FSTAT_SKIPPED_BIT; k++)
          if (rdata[k]) cov_fuse_error.sample(k);
      end
      if (acc_addr[9:6] == 4'd1 && acc_addr[3:0] == CREG_REPAIR_STATUS &&
          int'(acc_addr[5:4]) < NC && rdata[RSTAT_OUTCOME_LSB+:3] != 3'd0)
        cov_repair.sample(int'(rdata[RSTAT_OUTCOME_LSB+:3]), wm_cl_shape(CL_SHAPE, acc_addr[5:4]));
    end
  end

  // Classify each refused start by the controllers whose setting it refused
  always @(posedge clk) begin
    if (rst_n && start_refused && start_reason == RUN_ERR_ALGO) begin
      for (int c = 0; c < NC; c++) begin
        logic [CFG_W-1:0] cfg;
        cfg = ctrl_cfg[c*CFG_STRIDE+:CFG_W];
        if (!algo_bad[c]) continue;
        if (wm_cl_shape(CL_SHAPE, c) == SHAPE_R32) begin
          if (cfg[CFG_ALGO_LSB+ALGO_STORE_BIT]) cov_rom_refusal.sample(REFUSE_PROGRAM);
          else if (cfg[CFG_ALGO_LSB+:ALGO_W] != ALGO_ROM_READ) cov_rom_refusal.sample(REFUSE_ALGO);
          if (cfg[CFG_ORDER_LSB+:2] != ORDER_FAST_ROW) cov_rom_refusal.sample(REFUSE_ORDER);
          if (cfg[CFG_BG_LSB+:2] != BG_SOLID) cov_rom_refusal.sample(REFUSE_BACKGROUND);
        end else if (cfg[CFG_ALGO_LSB+:ALGO_W] == ALGO_ROM_READ) begin
          cov_rom_refusal.sample(REFUSE_ROM_READ_ON_RAM);
        end
      end
    end
  end

  // Follow aborts and diagnosis stops of the ROM controllers
  logic [3:0] stopped_seen;

  always @(posedge clk) begin
    stopped_seen <= diag_stopped;
    if (rst_n) begin
      for (int c = 0; c < NC; c++) begin
        if (wm_cl_shape(CL_SHAPE, c) != SHAPE_R32) continue;
        if (run_abort[c] && sched_busy[c]) cov_rom_run.sample(ROM_ABORT_MID_RUN);
        if (diag_stopped[c] && !stopped_seen[c])
          cov_rom_run.sample(stop_at[c*STOP_AT_W+DIAG_ELEM_LSB+:5] == 5'd0 ? ROM_STOP_UP : ROM_STOP_DOWN);
      end
    end
  end

  // Sample ROM results and MISR readouts as the requester reads them
  always @(posedge clk) begin
    if (rst_n && acc_read && !acc_err) begin
      for (int c = 0; c < NC; c++) begin
        int first;
        if (wm_cl_shape(CL_SHAPE, c) != SHAPE_R32) continue;
        first = wm_cl_first(CL_MEMS, c);
        for (int m = first; m < first + wm_cl_mems(CL_MEMS, c); m++) begin
          if (acc_addr == REG_RESULT0 + 10'(m / 8)) begin
            case (rdata[(m%8)*RES_W+:RES_W])
              RES_PASS: cov_rom_run.sample(ROM_PASS);
              RES_FAIL: cov_rom_run.sample(ROM_FAIL);
              RES_ABORTED: cov_rom_run.sample(ROM_ABORTED);
              default: ;
            endcase
          end
        end
        if (acc_addr[9:6] == 4'd1 && int'(acc_addr[5:4]) == c && acc_addr[3:0] == CREG_READOUT_DATA &&
            diag_stopped[c] && readout_window[c*2+:2] == 2'd0)
          cov_rom_run.sample(ROM_READOUT);
      end
    end
  end

endmodule

// ROM collar events, bound into each R32 collar
module wm_cover_rom_collar #(
    parameter [31:0] SIGNATURE = 32'h0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        batch,
    input logic        check,
    input logic [31:0] misr,
    input logic        hold_safe,
    input logic        hold_clamp,
    input logic        hold_intest,
    input logic        test_active,
    input logic        f_me
);

  typedef enum int {
    CHECK_PASS = 0,
    CHECK_FAIL = 1,
    HOLD_SAFE = 2,
    HOLD_CLAMP = 3,
    HOLD_INTEST = 4,
    ISO_ENTRY_READ = 5
  } collar_event_t;

  covergroup cg_rom_collar with function sample (int kind);
    cp_kind: coverpoint kind {
      bins check_pass = {CHECK_PASS};
      bins check_fail = {CHECK_FAIL};
      bins hold_safe_mid_run = {HOLD_SAFE};
      bins hold_clamp_mid_run = {HOLD_CLAMP};
      bins hold_intest_mid_run = {HOLD_INTEST};
      bins iso_entry_with_read = {ISO_ENTRY_READ};
    }
  endgroup

  cg_rom_collar cov_rom_collar = new;

  logic [2:0] holds_seen;
  logic       read_at_edge;

  // Sample the check, holds that arrive inside a batch, and the isolating edge
  // A functional read is accepted at the isolating edge when f_me is high in the last cycle
  // before test_active rises.
  always @(posedge clk) begin
    holds_seen   <= {hold_intest, hold_clamp, hold_safe};
    read_at_edge <= f_me && !test_active;
    if (rst_n) begin
      if (check) cov_rom_collar.sample(misr == SIGNATURE ? CHECK_PASS : CHECK_FAIL);
      if (batch && hold_safe && !holds_seen[0]) cov_rom_collar.sample(HOLD_SAFE);
      if (batch && hold_clamp && !holds_seen[1]) cov_rom_collar.sample(HOLD_CLAMP);
      if (batch && hold_intest && !holds_seen[2]) cov_rom_collar.sample(HOLD_INTEST);
      if (read_at_edge && test_active) cov_rom_collar.sample(ISO_ENTRY_READ);
    end
  end

endmodule

// CAM overflow, bound into each controller
module wm_cover_ctrl (
    input logic       clk,
    input logic       rst_n,
    input logic       cell_valid,
    input logic [2:0] op,
    input logic       overflow
);

  // A cell reaches the CAM's overflow flag two cycles after it is offered
  localparam int CAM_LATENCY = 2;
  localparam int HISTORY = 8;

  covergroup cg_overflow with function sample (int op_index);
    // Name each bin, because array bins start from random counts under random initial state
    cp_op: coverpoint op_index {
      bins op0 = {0};
      bins op1 = {1};
      bins op2 = {2};
      bins op3 = {3};
      bins op4 = {4};
      bins op5 = {5};
    }
  endgroup

  cg_overflow cov_overflow = new;

  logic [HISTORY-1:0] hist_valid;
  logic [2:0] hist_op[HISTORY];
  logic overflow_seen;

  // Keep the op of recent cells and sample the one that overflowed
  always @(posedge clk) begin
    if (!rst_n) begin
      hist_valid <= '0;
      overflow_seen <= 1'b0;
    end else begin
      hist_valid <= {hist_valid[HISTORY-2:0], cell_valid};
      for (int k = HISTORY - 1; k > 0; k--) hist_op[k] <= hist_op[k-1];
      hist_op[0] <= op;
      overflow_seen <= overflow;
      if (overflow && !overflow_seen) begin
        for (int k = CAM_LATENCY - 1; k < HISTORY; k++) begin
          if (hist_valid[k]) begin
            cov_overflow.sample(int'(hist_op[k]));
            break;
          end
        end
      end
    end
  end

endmodule

// Resets against the fuse phases and ROM runs, bound into the core
module wm_cover_core #(
    parameter integer NC = 4,
    parameter [7:0] CL_SHAPE = 8'h90
) (
    input logic       clk,
    input logic       rst_n,
    input logic       trst_n,
    input logic [3:0] wsp_wrstn,
    input logic       repair_ready,
    input logic       fuse_busy,
    input logic       any_test_active,
    input logic       efuse_rd,
    input logic [5:0] efuse_addr,
    input logic       efuse_ready,
    input logic       efuse_pgm,
    input logic [10:0] efuse_bit,
    input logic       fuse_chain_req,
    input logic [3:0] sched_busy
);

`include "wm_shapes.vh"
`include "wm_cluster.vh"

  typedef enum int {
    RESET_RST_N = 0,
    RESET_TRST_N = 1,
    RESET_WRSTN = 2
  } reset_kind_t;

  typedef enum int {
    LOAD_NONE = 0,
    LOAD_WAIT = 1,
    LOAD_READ = 2,
    LOAD_GAP = 3,
    LOAD_TAIL = 4,
    LOAD_APPLY = 5
  } load_phase_t;

  typedef enum int {
    PROG_NONE = 0,
    PROG_DECODE = 1,
    PROG_SEGMENT = 2,
    PROG_BLOW = 3,
    PROG_VERIFY = 4,
    PROG_COMMIT = 5,
    PROG_CLEAR = 6
  } prog_phase_t;

  covergroup cg_load_reset with function sample (int kind, int phase);
    cp_kind: coverpoint kind {
      bins rst_n = {RESET_RST_N};
      bins trst_n = {RESET_TRST_N};
      bins wrstn = {RESET_WRSTN};
    }
    cp_phase: coverpoint phase {
      bins wait_read = {LOAD_WAIT};
      bins read = {LOAD_READ};
      bins between_reads = {LOAD_GAP};
      bins after_reads = {LOAD_TAIL};
      bins apply = {LOAD_APPLY};
    }
    x_load: cross cp_kind, cp_phase;
  endgroup

  covergroup cg_prog_reset with function sample (int kind, int phase);
    cp_kind: coverpoint kind {
      bins rst_n = {RESET_RST_N};
      bins trst_n = {RESET_TRST_N};
      bins wrstn = {RESET_WRSTN};
    }
    cp_phase: coverpoint phase {
      bins decode = {PROG_DECODE};
      bins segment = {PROG_SEGMENT};
      bins blow = {PROG_BLOW};
      bins verify = {PROG_VERIFY};
      bins commit = {PROG_COMMIT};
      bins clear = {PROG_CLEAR};
    }
    x_prog: cross cp_kind, cp_phase;
  endgroup

  // Resets that arrive while a ROM controller runs
  covergroup cg_rom_reset with function sample (int kind);
    cp_kind: coverpoint kind {
      bins rst_n = {RESET_RST_N};
      bins trst_n = {RESET_TRST_N};
      bins wrstn = {RESET_WRSTN};
    }
  endgroup

  cg_load_reset cov_load_reset = new;
  cg_prog_reset cov_prog_reset = new;
  cg_rom_reset cov_rom_reset = new;

  function automatic logic [3:0] rom_clusters();
    logic [3:0] mask = '0;
    for (int c = 0; c < NC; c++) mask[c] = wm_cl_shape(CL_SHAPE, c) == SHAPE_R32;
    return mask;
  endfunction

  localparam logic [3:0] ROM_CLUSTERS = rom_clusters();

  // Keep the last clock's busy flags, because a reset clears them at its own edge
  // Start the copy at 0, so that the first reset of a test is not counted from a random value.
  logic rom_busy_seen = 1'b0;

  always @(posedge clk) rom_busy_seen <= rst_n && |(sched_busy & ROM_CLUSTERS);

  localparam logic [6:0] FUSE_WORDS = 7'd64;

  load_phase_t load_phase;
  prog_phase_t prog_phase;
  logic read_pending;
  logic [6:0] words_read;
  logic test_active_seen;
  logic [3:0] wrstn_seen;
  logic [5:0] record_word;

  // Follow the power-on load from the eFuse port
  // The load waits for its first read from the release of rst_n, so reset enters that phase.
  // A read counts until the cycle after its data, as the testbench's load phases do.
  // A record is being applied while the fuse controller requests a chain access. The repair
  // ports cannot show it, because they also move in the first cycles after reset, before any
  // record has been read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_phase <= LOAD_WAIT;
      read_pending <= 1'b0;
      words_read <= 7'd0;
    end else if (repair_ready) begin
      load_phase <= LOAD_NONE;
    end else begin
      if (efuse_rd) read_pending <= 1'b1;
      else if (efuse_ready) read_pending <= 1'b0;
      if (efuse_rd && words_read != FUSE_WORDS) words_read <= words_read + 7'd1;
      if (words_read == FUSE_WORDS && !read_pending && !efuse_ready) load_phase <= LOAD_TAIL;
      else if (efuse_rd || read_pending || efuse_ready) load_phase <= LOAD_READ;
      else if (load_phase != LOAD_WAIT) load_phase <= LOAD_GAP;
      else load_phase <= LOAD_WAIT;
    end
  end

  // Follow fuse programming from the eFuse port and test_active
  // The blow pass reads each further word of a record before its pulses, so only the read
  // that returns to the record's first word starts the verify pass.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_phase <= PROG_NONE;
      test_active_seen <= 1'b0;
      record_word <= 6'd0;
    end else begin
      test_active_seen <= any_test_active;
      if (efuse_pgm && prog_phase != PROG_BLOW && prog_phase != PROG_VERIFY &&
          prog_phase != PROG_COMMIT)
        record_word <= efuse_bit[10:5];
      if (!fuse_busy) prog_phase <= PROG_NONE;
      else if (prog_phase == PROG_NONE) prog_phase <= PROG_DECODE;
      else if (efuse_pgm) begin
        if (prog_phase == PROG_VERIFY || prog_phase == PROG_COMMIT) prog_phase <= PROG_COMMIT;
        else prog_phase <= PROG_BLOW;
      end else if (efuse_rd && prog_phase == PROG_BLOW && efuse_addr == record_word)
        prog_phase <= PROG_VERIFY;
      else if (any_test_active && !test_active_seen) begin
        if (prog_phase == PROG_DECODE) prog_phase <= PROG_SEGMENT;
        else if (prog_phase == PROG_COMMIT) prog_phase <= PROG_CLEAR;
      end
    end
  end

  function automatic void sample_reset(int kind);
    if (load_phase != LOAD_NONE) cov_load_reset.sample(kind, fuse_chain_req ? LOAD_APPLY : load_phase);
    if (prog_phase != PROG_NONE) cov_prog_reset.sample(kind, prog_phase);
  endfunction

  function automatic void sample_rom_reset(int kind);
    if (rom_busy_seen) cov_rom_reset.sample(kind);
  endfunction

  // Sample each reset as it is asserted
  // The other resets count only while rst_n is high, because the phases hold their reset
  // values while it is low.
  always @(negedge rst_n) begin
    sample_reset(RESET_RST_N);
    sample_rom_reset(RESET_RST_N);
  end
  always @(negedge trst_n) begin
    if (rst_n) begin
      sample_reset(RESET_TRST_N);
      sample_rom_reset(RESET_TRST_N);
    end
  end
  always @(wsp_wrstn) begin
    if (rst_n && |(wrstn_seen & ~wsp_wrstn)) sample_reset(RESET_WRSTN);
    if (rst_n && |(wrstn_seen & ~wsp_wrstn & ROM_CLUSTERS)) sample_rom_reset(RESET_WRSTN);
    wrstn_seen = wsp_wrstn;
  end

endmodule

bind wm_regmap wm_cover_regs #(
    .NC(NC),
    .CL_SHAPE(CL_SHAPE),
    .CL_MEMS(CL_MEMS)
) u_cover_regs (
    .clk(clk),
    .rst_n(rst_n),
    .run_start(run_start),
    .run_sel(64'(cfg_run_sel)),
    .ctrl_cfg(68'(ctrl_cfg)),
    .acc_read(acc_read_s),
    .acc_addr(acc_addr_s),
    .rdata(rs_rdata),
    .acc_err(rs_err),
    .start_refused(start_refused_s),
    .start_reason(3'(start_reason_s)),
    .algo_bad(4'(algo_bad_s)),
    .run_abort(4'(run_abort)),
    .sched_busy(4'(sched_busy)),
    .diag_stopped(4'(ctrl_diag_stopped)),
    .stop_at(76'(ctrl_stop_at)),
    .readout_window(8'(ctrl_readout_window))
);

bind wm_ctrl wm_cover_ctrl u_cover_ctrl (
    .clk(clk),
    .rst_n(rst_n),
    .cell_valid(an_cell_valid),
    .op(lag_op),
    .overflow(an_overflow)
);

bind wm_mbist_core wm_cover_core #(
    .NC(NC),
    .CL_SHAPE(CL_SHAPE)
) u_cover_core (
    .clk(clk),
    .rst_n(rst_n),
    .trst_n(trst_n),
    .wsp_wrstn(4'(wsp_wrstn)),
    .repair_ready(repair_ready),
    .fuse_busy(fuse_busy),
    .any_test_active(|test_active),
    .efuse_rd(efuse_rd),
    .efuse_addr(efuse_addr),
    .efuse_ready(efuse_ready),
    .efuse_pgm(efuse_pgm),
    .efuse_bit(efuse_bit),
    .fuse_chain_req(|fc_ch_req),
    .sched_busy(4'(sched_busy))
);

bind wm_collar_r32 wm_cover_rom_collar #(
    .SIGNATURE(SIGNATURE)
) u_cover_rom_collar (
    .clk(clk),
    .rst_n(rst_n),
    .batch(col_en_q),
    .check(col_check_q),
    .misr(misr_q),
    .hold_safe(hold_safe),
    .hold_clamp(hold_clamp),
    .hold_intest(hold_intest),
    .test_active(test_active),
    .f_me(f_me)
);

`endif
