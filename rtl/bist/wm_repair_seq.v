// Repair phase sequencer

module wm_repair_seq (
    clk,
    rst_n,
    run_start,
    seq_go,
    seq_fail_map,
    seq_stop_req,
    seq_eng_start,
    seq_eng_mask,
    seq_eng_keep,
    seq_eng_cmd_only,
    seq_eng_skip_walk,
    seq_eng_halt,
    seq_iosel,
    eng_done,
    lag_fail,
    lag_addr,
    an_clear,
    an_seg,
    an_tmap_seg,
    an_has_unused,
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
    an_new_seg,
    an_new_mask,
    an_bad_mask,
    an_super_mask,
    ch_req,
    ch_write,
    ch_mem,
    ch_wdata,
    ch_ack,
    ch_rdata,
    seq_busy,
    seq_done,
    seq_aborted,
    seq_report,
    seq_status
);

  parameter integer SHAPE = 0;
  parameter integer NMEM = 1;
  parameter integer AW = 11;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"
  `include "wm_repair.vh"

  localparam integer DW = wm_shape_dw(SHAPE);
  localparam integer GROUPS = wm_shape_groups(SHAPE);
  localparam integer SEG_W = wm_seg_w(SHAPE);
  localparam integer SPARE_ROWS = wm_shape_spare_rows(SHAPE);
  localparam integer SPARE_COLS = wm_shape_spare_cols(SHAPE);
  localparam integer GROUP_W = IO_IDX_W - 3;
  localparam integer STATUS_W = RSTAT_SUPERSEDED_LSB + MAX_SPARES;
  localparam integer LAST_MEM_INT = NMEM - 1;
  localparam integer LAST_GROUP_INT = GROUPS - 1;
  localparam integer LAST_IO_INT = DW - 1;
  localparam [CMD_IDX_W-1:0] LAST_MEM = LAST_MEM_INT[CMD_IDX_W-1:0];
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_INT[GROUP_W-1:0];
  localparam [IO_IDX_W-1:0] LAST_IO = LAST_IO_INT[IO_IDX_W-1:0];

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] SQ_IDLE = 4'd0;
  localparam [STATE_W-1:0] SQ_NEXT = 4'd1;
  localparam [STATE_W-1:0] SQ_ENABLE = 4'd2;
  localparam [STATE_W-1:0] SQ_READ = 4'd3;
  localparam [STATE_W-1:0] SQ_MAP = 4'd4;
  localparam [STATE_W-1:0] SQ_WRITE = 4'd5;
  localparam [STATE_W-1:0] SQ_SCAN = 4'd6;
  localparam [STATE_W-1:0] SQ_SUB = 4'd7;
  localparam [STATE_W-1:0] SQ_CHECK = 4'd8;
  localparam [STATE_W-1:0] SQ_BIRA = 4'd9;
  localparam [STATE_W-1:0] SQ_RELEASE = 4'd10;
  localparam [STATE_W-1:0] SQ_REPORT = 4'd11;

  localparam [1:0] WR_TMAP = 2'd0;
  localparam [1:0] WR_RESTORE = 2'd1;
  localparam [1:0] WR_TENTATIVE = 2'd2;
  localparam [1:0] WR_COMMIT = 2'd3;

  localparam [1:0] PH_GROUP = 2'd0;
  localparam [1:0] PH_BIT = 2'd1;
  localparam [1:0] PH_VERIFY = 2'd2;

  // Ports
  input clk;
  input rst_n;
  input run_start;
  input seq_go;
  input [NMEM-1:0] seq_fail_map;
  input seq_stop_req;
  output seq_eng_start;
  output [NMEM-1:0] seq_eng_mask;
  output seq_eng_keep;
  output seq_eng_cmd_only;
  output seq_eng_skip_walk;
  output seq_eng_halt;
  output [MAX_DW-1:0] seq_iosel;
  input eng_done;
  input lag_fail;
  input [AW-1:0] lag_addr;
  output an_clear;
  output [SEG_MAX_W-1:0] an_seg;
  input [SEG_MAX_W-1:0] an_tmap_seg;
  input an_has_unused;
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
  input [SEG_MAX_W-1:0] an_new_seg;
  input [MAX_SPARES-1:0] an_new_mask;
  input [MAX_SPARES-1:0] an_bad_mask;
  input [MAX_SPARES-1:0] an_super_mask;
  output ch_req;
  output ch_write;
  output [CMD_IDX_W-1:0] ch_mem;
  output [SEG_MAX_W-1:0] ch_wdata;
  input ch_ack;
  input [SEG_MAX_W-1:0] ch_rdata;
  output seq_busy;
  output seq_done;
  output seq_aborted;
  output seq_report;
  output [STATUS_W-1:0] seq_status;

  reg  [  STATE_W-1:0] sq_state_q;
  reg  [CMD_IDX_W-1:0] sq_mem_q;
  reg  [ IO_IDX_W-1:0] sq_io_q;
  reg  [          1:0] sq_phase_q;
  reg  [          1:0] sq_kind_q;
  reg                  sq_spare_q;
  reg                  sq_dirty_q;
  reg                  sq_abort_q;
  reg  [OUTCOME_W-1:0] sq_outcome_q;
  reg  [   GROUPS-1:0] sq_group_fail_q;
  reg                  sq_verify_fail_q;
  reg                  sq_start_q;
  reg                  sq_bira_start_q;
  reg                  sq_done_q;
  reg                  sq_done_late_q;
  reg                  sq_report_q;

  wire [  GROUP_W-1:0] sq_group = sq_io_q[IO_IDX_W-1:3];
  wire                 sq_in_sub = sq_state_q == SQ_SUB;
  wire                 sq_in_write = sq_state_q == SQ_WRITE;
  wire                 sq_in_report = sq_state_q == SQ_REPORT;
  wire                 sq_group_phase = sq_phase_q == PH_GROUP;
  wire                 sq_bit_phase = sq_phase_q == PH_BIT;
  wire                 sq_verify_phase = sq_phase_q == PH_VERIFY;
  wire                 sq_stop = sq_abort_q | seq_stop_req;
  wire                 sq_acked = (sq_in_write | (sq_state_q == SQ_READ)) & ch_ack;

  // Widen the fail map and the address to their index ranges
  reg  [ MAX_MEMS-1:0] sq_fail_ext;
  reg  [   MAX_AW-1:0] sq_addr_ext;

  always @(*) begin
    sq_fail_ext           = {MAX_MEMS{1'b0}};
    sq_fail_ext[NMEM-1:0] = seq_fail_map;
    sq_addr_ext           = {MAX_AW{1'b0}};
    sq_addr_ext[AW-1:0]   = lag_addr;
  end

  // Look up the group under test
  reg     sq_group_failed;
  integer group;

  always @(*) begin
    sq_group_failed = 1'b0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (sq_group == group[GROUP_W-1:0]) sq_group_failed = sq_group_fail_q[group];
    end
  end

  // Step the repair of one memory
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state_q       <= SQ_IDLE;
      sq_mem_q         <= {CMD_IDX_W{1'b0}};
      sq_io_q          <= {IO_IDX_W{1'b0}};
      sq_phase_q       <= PH_GROUP;
      sq_kind_q        <= WR_TMAP;
      sq_spare_q       <= 1'b0;
      sq_dirty_q       <= 1'b0;
      sq_abort_q       <= 1'b0;
      sq_outcome_q     <= OUTCOME_NONE;
      sq_group_fail_q  <= {GROUPS{1'b0}};
      sq_verify_fail_q <= 1'b0;
      sq_start_q       <= 1'b0;
      sq_bira_start_q  <= 1'b0;
      sq_done_q        <= 1'b0;
      sq_done_late_q   <= 1'b0;
      sq_report_q      <= 1'b0;
    end else begin
      sq_start_q      <= 1'b0;
      sq_bira_start_q <= 1'b0;
      sq_done_q       <= 1'b0;

      // report after the status register has taken the outcome, and end the phase after that
      sq_report_q     <= sq_in_report;
      sq_done_late_q  <= sq_done_q;

      if (run_start || seq_go) sq_abort_q <= 1'b0;
      else if (seq_stop_req && sq_state_q != SQ_IDLE) sq_abort_q <= 1'b1;

      // collect fails of the running sub-run
      if (sq_in_sub && sq_group_phase && lag_fail) begin
        sq_group_fail_q <= sq_group_fail_q | ({{(GROUPS - 1) {1'b0}}, 1'b1} << sq_group);
      end
      if (sq_in_sub && sq_verify_phase && lag_fail) sq_verify_fail_q <= 1'b1;

      // track test mappings and tentative spares in the segment
      if (sq_acked && sq_in_write) sq_dirty_q <= sq_kind_q != WR_RESTORE;

      case (sq_state_q)
        SQ_IDLE: begin
          if (seq_go) begin
            sq_state_q <= SQ_NEXT;
            sq_mem_q   <= {CMD_IDX_W{1'b0}};
          end
        end

        // pick the next failing memory in ascending order
        SQ_NEXT: begin
          if (sq_stop) begin
            sq_state_q <= SQ_IDLE;
            sq_done_q  <= 1'b1;
          end else if (sq_fail_ext[sq_mem_q]) begin
            sq_state_q   <= SQ_ENABLE;
            sq_start_q   <= 1'b1;
            sq_outcome_q <= OUTCOME_NONE;
            sq_dirty_q   <= 1'b0;
            sq_spare_q   <= 1'b0;
          end else if (sq_mem_q == LAST_MEM) begin
            sq_state_q <= SQ_IDLE;
            sq_done_q  <= 1'b1;
          end else begin
            sq_mem_q <= sq_mem_q + 1'b1;
          end
        end

        // isolate the memory, then read its segment
        SQ_ENABLE: begin
          if (eng_done) begin
            if (sq_stop) begin
              sq_state_q   <= SQ_RELEASE;
              sq_start_q   <= 1'b1;
              sq_outcome_q <= OUTCOME_ABORTED;
            end else begin
              sq_state_q <= SQ_READ;
            end
          end
        end

        SQ_READ: begin
          if (ch_ack) begin
            if (sq_stop) begin
              sq_state_q   <= SQ_RELEASE;
              sq_start_q   <= 1'b1;
              sq_outcome_q <= OUTCOME_ABORTED;
            end else begin
              sq_state_q <= SQ_MAP;
            end
          end
        end

        // test-map the unused spares, or go straight to the main pass
        SQ_MAP: begin
          sq_phase_q      <= PH_GROUP;
          sq_io_q         <= {IO_IDX_W{1'b0}};
          sq_group_fail_q <= {GROUPS{1'b0}};
          if (sq_stop) begin
            sq_state_q   <= SQ_RELEASE;
            sq_start_q   <= 1'b1;
            sq_outcome_q <= OUTCOME_ABORTED;
          end else if (an_has_unused) begin
            sq_state_q <= SQ_WRITE;
            sq_kind_q  <= WR_TMAP;
          end else begin
            sq_state_q <= SQ_SCAN;
          end
        end

        // write a segment and hold the request until the chain answers
        SQ_WRITE: begin
          if (ch_ack) begin
            if (sq_stop && sq_kind_q != WR_RESTORE) begin
              sq_state_q <= SQ_SCAN;
            end else if (sq_stop || sq_kind_q == WR_COMMIT) begin
              sq_state_q <= SQ_RELEASE;
              sq_start_q <= 1'b1;
              if (sq_stop) sq_outcome_q <= OUTCOME_ABORTED;
            end else begin
              case (sq_kind_q)
                WR_TMAP: begin
                  sq_state_q <= SQ_SCAN;
                  sq_spare_q <= 1'b1;
                end
                WR_RESTORE: begin
                  sq_spare_q      <= 1'b0;
                  sq_phase_q      <= PH_GROUP;
                  sq_io_q         <= {IO_IDX_W{1'b0}};
                  sq_group_fail_q <= {GROUPS{1'b0}};
                  if (sq_outcome_q != OUTCOME_NONE) begin
                    sq_state_q <= SQ_RELEASE;
                    sq_start_q <= 1'b1;
                  end else begin
                    sq_state_q <= SQ_SCAN;
                  end
                end
                default: begin
                  sq_state_q       <= SQ_SUB;
                  sq_start_q       <= 1'b1;
                  sq_phase_q       <= PH_VERIFY;
                  sq_verify_fail_q <= 1'b0;
                end
              endcase
            end
          end
        end

        // choose the next sub-run of a pass
        SQ_SCAN: begin
          if (sq_stop) begin
            sq_outcome_q <= OUTCOME_ABORTED;
            if (sq_dirty_q) begin
              sq_state_q <= SQ_WRITE;
              sq_kind_q  <= WR_RESTORE;
            end else begin
              sq_state_q <= SQ_RELEASE;
              sq_start_q <= 1'b1;
            end
          end else if (an_overflow && !sq_spare_q) begin
            sq_state_q <= SQ_CHECK;
          end else if (sq_group_phase || sq_group_failed) begin
            sq_state_q <= SQ_SUB;
            sq_start_q <= 1'b1;
          end else if (sq_group != LAST_GROUP) begin
            sq_io_q <= {sq_group + 1'b1, 3'b000};
          end else if (sq_spare_q) begin
            sq_state_q <= SQ_WRITE;
            sq_kind_q  <= WR_RESTORE;
          end else begin
            sq_state_q <= SQ_CHECK;
          end
        end

        // wait for the sub-run and step the compare mask
        SQ_SUB: begin
          if (eng_done) begin
            if (sq_stop) begin
              sq_outcome_q <= OUTCOME_ABORTED;
              if (sq_dirty_q) begin
                sq_state_q <= SQ_WRITE;
                sq_kind_q  <= WR_RESTORE;
              end else begin
                sq_state_q <= SQ_RELEASE;
                sq_start_q <= 1'b1;
              end
            end else if (sq_verify_phase) begin
              sq_state_q <= SQ_WRITE;
              if (sq_verify_fail_q) begin
                sq_kind_q    <= WR_RESTORE;
                sq_outcome_q <= OUTCOME_VERIFY_FAIL;
              end else begin
                sq_kind_q    <= WR_COMMIT;
                sq_outcome_q <= OUTCOME_REPAIRED;
              end
            end else if (sq_group_phase) begin
              sq_state_q <= SQ_SCAN;
              if (sq_group == LAST_GROUP) begin
                sq_phase_q <= PH_BIT;
                sq_io_q    <= {IO_IDX_W{1'b0}};
              end else begin
                sq_io_q <= {sq_group + 1'b1, 3'b000};
              end
            end else if (sq_io_q != LAST_IO) begin
              sq_state_q <= SQ_SCAN;
              sq_io_q    <= sq_io_q + 1'b1;
            end else if (sq_spare_q) begin
              sq_state_q <= SQ_WRITE;
              sq_kind_q  <= WR_RESTORE;
            end else begin
              sq_state_q <= SQ_CHECK;
            end
          end
        end

        // end on overflow or an empty map, else analyse
        // The start is registered, so it comes at least four cycles after the last cell.
        SQ_CHECK: begin
          if (sq_stop || an_overflow || an_empty) begin
            sq_state_q <= SQ_RELEASE;
            sq_start_q <= 1'b1;
            if (sq_stop) sq_outcome_q <= OUTCOME_ABORTED;
            else if (an_overflow) sq_outcome_q <= OUTCOME_OVERFLOW;
            else sq_outcome_q <= OUTCOME_NOT_REPRODUCED;
          end else begin
            sq_state_q      <= SQ_BIRA;
            sq_bira_start_q <= 1'b1;
          end
        end

        SQ_BIRA: begin
          if (sq_stop) begin
            sq_state_q   <= SQ_RELEASE;
            sq_start_q   <= 1'b1;
            sq_outcome_q <= OUTCOME_ABORTED;
          end else if (an_bira_done) begin
            if (an_bira_ok) begin
              sq_state_q <= SQ_WRITE;
              sq_kind_q  <= WR_TENTATIVE;
            end else begin
              sq_state_q   <= SQ_RELEASE;
              sq_start_q   <= 1'b1;
              sq_outcome_q <= OUTCOME_NO_COVER;
            end
          end
        end

        // leave isolation and report the outcome
        SQ_RELEASE: begin
          if (eng_done) sq_state_q <= SQ_REPORT;
        end

        SQ_REPORT: begin
          if (sq_stop || sq_mem_q == LAST_MEM) begin
            sq_state_q <= SQ_IDLE;
            sq_done_q  <= 1'b1;
          end else begin
            sq_state_q <= SQ_NEXT;
            sq_mem_q   <= sq_mem_q + 1'b1;
          end
        end

        default: sq_state_q <= SQ_IDLE;
      endcase
    end
  end

  // Keep the segment as read for every restore
  wire [SEG_W-1:0] sq_orig_q;

  wm_gated_reg #(
      .WIDTH    (SEG_W),
      .HAS_RESET(0)
  ) u_orig (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((sq_state_q == SQ_READ) & ch_ack),
      .d    (ch_rdata[SEG_W-1:0]),
      .q    (sq_orig_q)
  );

  reg [SEG_MAX_W-1:0] sq_orig_ext;

  always @(*) begin
    sq_orig_ext            = {SEG_MAX_W{1'b0}};
    sq_orig_ext[SEG_W-1:0] = sq_orig_q;
  end

  // Prove the new spares on commit
  reg     [SEG_MAX_W-1:0] sq_commit_seg;
  integer                 spare;

  always @(*) begin
    sq_commit_seg = an_new_seg;
    for (spare = 0; spare < SPARE_ROWS; spare = spare + 1) begin
      if (an_new_mask[spare]) begin
        sq_commit_seg[wm_seg_row_lsb(SHAPE, spare)+SPF_PENDING] = 1'b1;
        sq_commit_seg[wm_seg_row_lsb(SHAPE, spare)+SPF_TEST]    = 1'b0;
      end
    end
    for (spare = 0; spare < SPARE_COLS; spare = spare + 1) begin
      if (an_new_mask[MAX_SPARE_ROWS+spare]) begin
        sq_commit_seg[wm_seg_col_lsb(SHAPE, spare)+SPF_PENDING] = 1'b1;
        sq_commit_seg[wm_seg_col_lsb(SHAPE, spare)+SPF_TEST]    = 1'b0;
      end
    end
  end

  // Choose the written segment
  reg [SEG_MAX_W-1:0] sq_wdata;

  always @(*) begin
    case (sq_kind_q)
      WR_TMAP:      sq_wdata = an_tmap_seg;
      WR_TENTATIVE: sq_wdata = an_new_seg;
      WR_COMMIT:    sq_wdata = sq_commit_seg;
      default:      sq_wdata = sq_orig_ext;
    endcase
  end

  // Select the memory under repair
  reg     [NMEM-1:0] sq_mask;
  integer            mem;

  always @(*) begin
    for (mem = 0; mem < NMEM; mem = mem + 1) sq_mask[mem] = sq_mem_q == mem[CMD_IDX_W-1:0];
  end

  // Decode the compare mask, all ones outside group and I/O sub-runs
  reg     [MAX_DW-1:0] sq_iosel;
  integer              io;

  always @(*) begin
    for (io = 0; io < MAX_DW; io = io + 1) begin
      sq_iosel[io] = ~sq_in_sub | sq_verify_phase | (io >= DW) |
          ((sq_group == io[IO_IDX_W-1:3]) & (sq_group_phase | (sq_io_q[2:0] == io[2:0])));
    end
  end

  // Record the outcome of each memory
  wire [STATUS_W-1:0] sq_status_q;
  reg  [STATUS_W-1:0] sq_status_d;
  wire                sq_repaired = sq_outcome_q == OUTCOME_REPAIRED;
  wire                sq_aborted = sq_outcome_q == OUTCOME_ABORTED;

  always @(*) begin
    sq_status_d                                   = {STATUS_W{1'b0}};
    sq_status_d[RSTAT_MEM_LSB+:CMD_IDX_W]         = sq_mem_q;
    sq_status_d[RSTAT_OUTCOME_LSB+:OUTCOME_W]     = sq_outcome_q;
    sq_status_d[RSTAT_NEW_LSB+:MAX_SPARES]        = an_new_mask & {MAX_SPARES{sq_repaired}};
    sq_status_d[RSTAT_BAD_LSB+:MAX_SPARES]        = an_bad_mask & {MAX_SPARES{~sq_aborted}};
    sq_status_d[RSTAT_SUPERSEDED_LSB+:MAX_SPARES] = an_super_mask & {MAX_SPARES{sq_repaired}};
    if (run_start) sq_status_d = {STATUS_W{1'b0}};
  end

  wm_gated_reg #(
      .WIDTH    (STATUS_W),
      .HAS_RESET(1)
  ) u_status (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (run_start | sq_in_report),
      .d    (sq_status_d),
      .q    (sq_status_q)
  );

  wire sq_unused = an_bira_busy;

  // Drive the engine, the analysis unit and the chain
  assign seq_eng_start     = sq_start_q;
  assign seq_eng_mask      = sq_mask;
  assign seq_eng_keep      = (sq_state_q == SQ_ENABLE) | sq_in_sub;
  assign seq_eng_cmd_only  = (sq_state_q == SQ_ENABLE) | (sq_state_q == SQ_RELEASE);
  assign seq_eng_skip_walk = sq_in_sub | (sq_state_q == SQ_RELEASE);
  assign seq_eng_halt      = sq_abort_q | (sq_in_sub & an_overflow & ~sq_spare_q);
  assign seq_iosel         = sq_iosel;

  assign an_clear          = (sq_state_q == SQ_READ) & ch_ack;
  assign an_seg            = ch_rdata;
  assign an_spare_pass     = sq_spare_q;
  assign an_cell_valid     = sq_in_sub & sq_bit_phase & lag_fail;
  assign an_cell_row       = wm_shape_phys_row(SHAPE, sq_addr_ext);
  assign an_cell_io        = sq_io_q;
  assign an_bira_start     = sq_bira_start_q;

  assign ch_req            = (sq_state_q == SQ_READ) | sq_in_write;
  assign ch_write          = sq_in_write;
  assign ch_mem            = sq_mem_q;
  assign ch_wdata          = sq_wdata;

  assign seq_busy          = sq_state_q != SQ_IDLE;
  assign seq_done          = sq_done_late_q;
  assign seq_aborted       = sq_abort_q;
  assign seq_report        = sq_report_q;
  assign seq_status        = sq_status_q;

endmodule
