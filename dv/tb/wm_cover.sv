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
    input logic        acc_err
);

`include "wm_shapes.vh"
`include "wm_cluster.vh"
`include "wm_regmap.vh"

  localparam int CFG_STRIDE = CFG_W;

  typedef enum int {
    ALGO_MATS = 0,
    ALGO_MARCH_C = 1,
    ALGO_MARCH_SS = 2,
    ALGO_MARCH_SSR = 3,
    ALGO_PROGRAM = 4
  } algo_kind_t;

  // Algorithm, shape, address order and background of every started controller
  covergroup cg_run with function sample (int algo, int shape, int order, int background);
    cp_algo: coverpoint algo {
      bins mats = {ALGO_MATS};
      bins march_c = {ALGO_MARCH_C};
      bins march_ss = {ALGO_MARCH_SS};
      bins march_ssr = {ALGO_MARCH_SSR};
      bins user_program = {ALGO_PROGRAM};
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

  cg_run cov_run = new;
  cg_repair cov_repair = new;
  cg_fuse_error cov_fuse_error = new;

  function automatic int algo_kind(int algo);
    if (algo < 4) return algo;
    return ALGO_PROGRAM;
  endfunction

  function automatic bit cluster_selected(int cluster);
    int first;
    int count;
    first = wm_cl_first(CL_MEMS, cluster);
    count = wm_cl_mems(CL_MEMS, cluster);
    for (int m = 0; m < count; m++) if (run_sel[first+m]) return 1'b1;
    return 1'b0;
  endfunction

  // Sample every controller with a selected memory at an accepted start
  always @(posedge clk) begin
    if (rst_n && run_start) begin
      for (int c = 0; c < NC; c++) begin
        logic [CFG_W-1:0] cfg;
        cfg = ctrl_cfg[c*CFG_STRIDE+:CFG_W];
        if (cluster_selected(c))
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

// Resets against the fuse phases, bound into the core
module wm_cover_core (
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
    input logic       fuse_chain_req
);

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

  cg_load_reset cov_load_reset = new;
  cg_prog_reset cov_prog_reset = new;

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

  // Sample each reset as it is asserted
  // The other resets count only while rst_n is high, because the phases hold their reset
  // values while it is low.
  always @(negedge rst_n) sample_reset(RESET_RST_N);
  always @(negedge trst_n) if (rst_n) sample_reset(RESET_TRST_N);
  always @(wsp_wrstn) begin
    if (rst_n && |(wrstn_seen & ~wsp_wrstn)) sample_reset(RESET_WRSTN);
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
    .acc_err(rs_err)
);

bind wm_ctrl wm_cover_ctrl u_cover_ctrl (
    .clk(clk),
    .rst_n(rst_n),
    .cell_valid(an_cell_valid),
    .op(lag_op),
    .overflow(an_overflow)
);

bind wm_mbist_core wm_cover_core u_cover_core (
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
    .fuse_chain_req(|fc_ch_req)
);

`endif
