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
    seq_iosel_group,
    seq_iosel_bit,
    eng_done,
    lag_fail,
    lag_addr,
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
  localparam integer IO_BIT_W = 3;
  localparam integer GROUP_W = IO_IDX_W - IO_BIT_W;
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
  localparam [STATE_W-1:0] SQ_RELOAD = 4'd12;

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
  output [MAX_GROUPS-1:0] seq_iosel_group;
  output [IO_GROUP_W-1:0] seq_iosel_bit;
  input eng_done;
  input lag_fail;
  input [AW-1:0] lag_addr;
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
  output seq_busy;
  output seq_done;
  output seq_aborted;
  output seq_report;
  output [STATUS_W-1:0] seq_status;

  reg  [  STATE_W-1:0] seq_state_q;
  reg  [CMD_IDX_W-1:0] seq_mem_q;
  reg  [ IO_IDX_W-1:0] seq_io_q;
  reg  [          1:0] seq_phase_q;
  reg  [ SEG_WR_W-1:0] seq_kind_q;
  reg                  seq_spare_q;
  reg                  seq_second_q;
  reg                  seq_abort_q;
  reg  [OUTCOME_W-1:0] seq_outcome_q;
  reg  [   GROUPS-1:0] seq_group_on_q;
  reg                  seq_sub_fail_q;
  reg                  seq_start_q;
  reg                  seq_bira_start_q;
  reg                  seq_done_q;
  reg                  seq_done_late_q;
  reg                  seq_report_q;
  reg                  seq_run_start_q;

  wire [  GROUP_W-1:0] seq_group = seq_io_q[IO_IDX_W-1:IO_BIT_W];
  wire                 seq_in_sub = seq_state_q == SQ_SUB;
  wire                 seq_in_write = seq_state_q == SQ_WRITE;
  wire                 seq_in_report = seq_state_q == SQ_REPORT;
  wire                 seq_group_phase = seq_phase_q == PH_GROUP;
  wire                 seq_bit_phase = seq_phase_q == PH_BIT;
  wire                 seq_verify_phase = seq_phase_q == PH_VERIFY;
  wire                 seq_stop = seq_abort_q | seq_stop_req;
  wire                 seq_last_group = seq_group == LAST_GROUP;
  wire                 seq_group_end = &seq_io_q[IO_BIT_W-1:0] | (seq_io_q == LAST_IO);
  wire                 seq_sub_failed = seq_sub_fail_q | lag_fail;
  wire [ IO_IDX_W-1:0] seq_next_group_io = {seq_group + 1'b1, {IO_BIT_W{1'b0}}};

  // A segment differs from the one read while the last write was not a restore. Only the window
  // of a tentative write still holds the segment as read, so that restore reloads it first.
  // After a final write nothing holds the old addresses of the new spares, so a restore then
  // writes every flag as read but leaves those out-of-service fields on their new lines.
  wire                 seq_dirty = seq_kind_q != SEG_WR_RESTORE;
  wire [  STATE_W-1:0] seq_restore_state = (seq_kind_q == SEG_WR_TENTATIVE) ? SQ_RELOAD : SQ_WRITE;

  // Widen the fail map and the address to their index ranges
  reg  [ MAX_MEMS-1:0] seq_fail_ext;
  reg  [   MAX_AW-1:0] seq_addr_ext;

  always @(*) begin
    seq_fail_ext           = {MAX_MEMS{1'b0}};
    seq_fail_ext[NMEM-1:0] = seq_fail_map;
    seq_addr_ext           = {MAX_AW{1'b0}};
    seq_addr_ext[AW-1:0]   = lag_addr;
  end

  // Look up the group under test
  reg     [GROUPS-1:0] seq_group_hot;
  reg                  seq_group_on;
  integer              group;

  always @(*) begin
    seq_group_on = 1'b0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      seq_group_hot[group] = seq_group == group[GROUP_W-1:0];
      if (seq_group_hot[group]) seq_group_on = seq_group_on_q[group];
    end
  end

  wire seq_second_next = seq_spare_q & ~seq_second_q & an_second_ok;

  // Step the repair of one memory
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q      <= SQ_IDLE;
      seq_mem_q        <= {CMD_IDX_W{1'b0}};
      seq_io_q         <= {IO_IDX_W{1'b0}};
      seq_phase_q      <= PH_GROUP;
      seq_kind_q       <= SEG_WR_RESTORE;
      seq_spare_q      <= 1'b0;
      seq_second_q     <= 1'b0;
      seq_abort_q      <= 1'b0;
      seq_outcome_q    <= OUTCOME_NONE;
      seq_group_on_q   <= {GROUPS{1'b0}};
      seq_sub_fail_q   <= 1'b0;
      seq_start_q      <= 1'b0;
      seq_bira_start_q <= 1'b0;
      seq_done_q       <= 1'b0;
      seq_done_late_q  <= 1'b0;
      seq_report_q     <= 1'b0;
      seq_run_start_q  <= 1'b0;
    end else begin
      seq_start_q      <= 1'b0;
      seq_bira_start_q <= 1'b0;
      seq_done_q       <= 1'b0;

      // report after the status register has taken the outcome, and end the phase after that
      seq_report_q     <= seq_in_report;
      seq_done_late_q  <= seq_done_q;

      // Clear from a registered copy of the start, which keeps the wide start net off these loads.
      // A read of the status comes at least two cycles after the start anyway.
      seq_run_start_q  <= run_start;

      if (seq_run_start_q) seq_abort_q <= 1'b0;
      else if (seq_stop_req && (seq_go || seq_state_q != SQ_IDLE)) seq_abort_q <= 1'b1;
      else if (seq_go) seq_abort_q <= 1'b0;

      // collect fails of the running sub-run
      if (seq_in_sub && lag_fail) seq_sub_fail_q <= 1'b1;

      case (seq_state_q)
        SQ_IDLE: begin
          if (seq_go) begin
            seq_state_q <= SQ_NEXT;
            seq_mem_q   <= {CMD_IDX_W{1'b0}};
          end
        end

        // pick the next failing memory in ascending order
        SQ_NEXT: begin
          // A stop in the cycle that picks a memory still reports it as ABORTED. Nothing is
          // isolated or rotated yet, so the report follows at once.
          if (seq_stop && seq_fail_ext[seq_mem_q]) begin
            seq_state_q   <= SQ_REPORT;
            seq_outcome_q <= OUTCOME_ABORTED;
          end else if (seq_stop) begin
            seq_state_q <= SQ_IDLE;
            seq_done_q  <= 1'b1;
          end else if (seq_fail_ext[seq_mem_q]) begin
            seq_state_q   <= SQ_ENABLE;
            seq_start_q   <= 1'b1;
            seq_outcome_q <= OUTCOME_NONE;
            seq_kind_q    <= SEG_WR_RESTORE;
            seq_spare_q   <= 1'b0;
            seq_second_q  <= 1'b0;
          end else if (seq_mem_q == LAST_MEM) begin
            seq_state_q <= SQ_IDLE;
            seq_done_q  <= 1'b1;
          end else begin
            seq_mem_q <= seq_mem_q + 1'b1;
          end
        end

        // isolate the memory, then read its segment
        SQ_ENABLE: begin
          if (eng_done) begin
            if (seq_stop) begin
              seq_state_q   <= SQ_RELEASE;
              seq_start_q   <= 1'b1;
              seq_outcome_q <= OUTCOME_ABORTED;
            end else begin
              seq_state_q <= SQ_READ;
            end
          end
        end

        SQ_READ: begin
          if (ch_ack) begin
            if (seq_stop) begin
              seq_state_q   <= SQ_RELEASE;
              seq_start_q   <= 1'b1;
              seq_outcome_q <= OUTCOME_ABORTED;
            end else begin
              seq_state_q <= SQ_MAP;
            end
          end
        end

        // test-map the unused spares, or go straight to the main pass
        SQ_MAP: begin
          seq_phase_q    <= PH_GROUP;
          seq_io_q       <= {IO_IDX_W{1'b0}};
          seq_group_on_q <= {GROUPS{1'b1}};
          if (seq_stop) begin
            seq_state_q   <= SQ_RELEASE;
            seq_start_q   <= 1'b1;
            seq_outcome_q <= OUTCOME_ABORTED;
          end else if (an_has_unused) begin
            seq_state_q <= SQ_WRITE;
            seq_kind_q  <= SEG_WR_TMAP;
          end else begin
            seq_state_q <= SQ_SCAN;
          end
        end

        // write a segment and hold the request until the chain answers
        SQ_WRITE: begin
          if (ch_ack) begin
            if (seq_stop && seq_dirty) begin
              seq_state_q <= SQ_SCAN;
            end else if (seq_stop || seq_kind_q == SEG_WR_COMMIT) begin
              seq_state_q <= SQ_RELEASE;
              seq_start_q <= 1'b1;
              if (seq_stop) seq_outcome_q <= OUTCOME_ABORTED;
            end else begin
              case (seq_kind_q)
                SEG_WR_TMAP: begin
                  seq_state_q <= SQ_SCAN;
                  seq_spare_q <= 1'b1;
                end
                SEG_WR_RESTORE: begin
                  seq_spare_q    <= 1'b0;
                  seq_second_q   <= 1'b0;
                  seq_phase_q    <= PH_GROUP;
                  seq_io_q       <= {IO_IDX_W{1'b0}};
                  seq_group_on_q <= {GROUPS{1'b1}};
                  if (seq_outcome_q != OUTCOME_NONE) begin
                    seq_state_q <= SQ_RELEASE;
                    seq_start_q <= 1'b1;
                  end else begin
                    seq_state_q <= SQ_SCAN;
                  end
                end
                default: begin
                  seq_state_q    <= SQ_SUB;
                  seq_start_q    <= 1'b1;
                  seq_phase_q    <= PH_VERIFY;
                  seq_sub_fail_q <= 1'b0;
                end
              endcase
            end
          end
        end

        // take the window back into the analysis unit before the restore
        SQ_RELOAD: begin
          seq_state_q <= SQ_WRITE;
        end

        // choose the next sub-run of a pass
        // The group flags mark the groups to run in the group phase and the failing groups in
        // the I/O phase. A pass ends past the last group of the I/O phase.
        SQ_SCAN: begin
          if (seq_stop) begin
            seq_outcome_q <= OUTCOME_ABORTED;
            if (seq_dirty) begin
              seq_state_q <= seq_restore_state;
              seq_kind_q  <= SEG_WR_RESTORE;
            end else begin
              seq_state_q <= SQ_RELEASE;
              seq_start_q <= 1'b1;
            end
          end else if (an_overflow && !seq_spare_q) begin
            seq_state_q <= SQ_CHECK;
          end else if (seq_group_on) begin
            seq_state_q    <= SQ_SUB;
            seq_start_q    <= 1'b1;
            seq_sub_fail_q <= 1'b0;
          end else if (!seq_last_group) begin
            seq_io_q <= seq_next_group_io;
          end else if (seq_group_phase) begin
            seq_phase_q <= PH_BIT;
            seq_io_q    <= {IO_IDX_W{1'b0}};
          end else if (seq_second_next) begin
            seq_state_q    <= SQ_WRITE;
            seq_kind_q     <= SEG_WR_TMAP;
            seq_second_q   <= 1'b1;
            seq_phase_q    <= PH_GROUP;
            seq_io_q       <= {IO_IDX_W{1'b0}};
            seq_group_on_q <= an_tmap_groups[GROUPS-1:0];
          end else if (seq_spare_q) begin
            seq_state_q <= SQ_WRITE;
            seq_kind_q  <= SEG_WR_RESTORE;
          end else begin
            seq_state_q <= SQ_CHECK;
          end
        end

        // wait for the sub-run and step the compare mask
        SQ_SUB: begin
          if (eng_done) begin
            if (seq_stop) begin
              seq_outcome_q <= OUTCOME_ABORTED;
              if (seq_dirty) begin
                seq_state_q <= seq_restore_state;
                seq_kind_q  <= SEG_WR_RESTORE;
              end else begin
                seq_state_q <= SQ_RELEASE;
                seq_start_q <= 1'b1;
              end
            end else if (seq_verify_phase) begin
              if (seq_sub_failed) begin
                seq_state_q   <= seq_restore_state;
                seq_kind_q    <= SEG_WR_RESTORE;
                seq_outcome_q <= OUTCOME_VERIFY_FAIL;
              end else begin
                seq_state_q   <= SQ_WRITE;
                seq_kind_q    <= SEG_WR_COMMIT;
                seq_outcome_q <= OUTCOME_REPAIRED;
              end
            end else if (seq_group_phase) begin
              seq_state_q <= SQ_SCAN;
              seq_group_on_q <= (seq_group_on_q & ~seq_group_hot) |
                  (seq_group_hot & {GROUPS{seq_sub_failed}});
              if (seq_last_group) begin
                seq_phase_q <= PH_BIT;
                seq_io_q    <= {IO_IDX_W{1'b0}};
              end else begin
                seq_io_q <= seq_next_group_io;
              end
            end else begin
              seq_state_q <= SQ_SCAN;
              if (seq_group_end) seq_group_on_q <= seq_group_on_q & ~seq_group_hot;
              else seq_io_q <= seq_io_q + 1'b1;
            end
          end
        end

        // end on overflow or an empty map, else analyse
        // The analysis start is registered, which keeps it four cycles clear of the last cell.
        SQ_CHECK: begin
          if (seq_stop || an_overflow || an_empty) begin
            seq_state_q <= SQ_RELEASE;
            seq_start_q <= 1'b1;
            if (seq_stop) seq_outcome_q <= OUTCOME_ABORTED;
            else if (an_overflow) seq_outcome_q <= OUTCOME_OVERFLOW;
            else seq_outcome_q <= OUTCOME_NOT_REPRODUCED;
          end else begin
            seq_state_q      <= SQ_BIRA;
            seq_bira_start_q <= 1'b1;
          end
        end

        SQ_BIRA: begin
          if (seq_stop) begin
            seq_state_q   <= SQ_RELEASE;
            seq_start_q   <= 1'b1;
            seq_outcome_q <= OUTCOME_ABORTED;
          end else if (an_bira_done) begin
            if (an_bira_ok) begin
              seq_state_q <= SQ_WRITE;
              seq_kind_q  <= SEG_WR_TENTATIVE;
            end else begin
              seq_state_q   <= SQ_RELEASE;
              seq_start_q   <= 1'b1;
              seq_outcome_q <= OUTCOME_NO_COVER;
            end
          end
        end

        // leave isolation and report the outcome
        SQ_RELEASE: begin
          if (eng_done) seq_state_q <= SQ_REPORT;
        end

        SQ_REPORT: begin
          if (seq_stop || seq_mem_q == LAST_MEM) begin
            seq_state_q <= SQ_IDLE;
            seq_done_q  <= 1'b1;
          end else begin
            seq_state_q <= SQ_NEXT;
            seq_mem_q   <= seq_mem_q + 1'b1;
          end
        end

        default: seq_state_q <= SQ_IDLE;
      endcase
    end
  end

  // Select the memory under repair
  reg     [NMEM-1:0] seq_mask;
  integer            mem;

  always @(*) begin
    for (mem = 0; mem < NMEM; mem = mem + 1) seq_mask[mem] = seq_mem_q == mem[CMD_IDX_W-1:0];
  end

  // Decode the compare mask as groups and bits, all ones outside group and I/O sub-runs
  // The mask changes only while the engine is idle between sub-runs, so its path to the collar
  // compares can carry a multicycle exception.

  wire                     seq_open = ~seq_in_sub | seq_verify_phase;
  reg     [MAX_GROUPS-1:0] seq_group_open;
  reg     [IO_GROUP_W-1:0] seq_bit_open;
  integer                  io;

  always @(*) begin
    for (io = 0; io < MAX_GROUPS; io = io + 1) begin
      seq_group_open[io] = seq_open | (io >= GROUPS) | (seq_group == io[GROUP_W-1:0]);
    end
    for (io = 0; io < IO_GROUP_W; io = io + 1) begin
      seq_bit_open[io] = seq_open | seq_group_phase | (seq_io_q[IO_BIT_W-1:0] == io[IO_BIT_W-1:0]);
    end
  end

  // Record the outcome of each memory
  wire [STATUS_W-1:0] seq_status_q;
  reg  [STATUS_W-1:0] seq_status_d;
  wire                seq_repaired = seq_outcome_q == OUTCOME_REPAIRED;
  wire                seq_was_aborted = seq_outcome_q == OUTCOME_ABORTED;

  always @(*) begin
    seq_status_d                                   = {STATUS_W{1'b0}};
    seq_status_d[RSTAT_MEM_LSB+:CMD_IDX_W]         = seq_mem_q;
    seq_status_d[RSTAT_OUTCOME_LSB+:OUTCOME_W]     = seq_outcome_q;
    seq_status_d[RSTAT_NEW_LSB+:MAX_SPARES]        = an_new_mask & {MAX_SPARES{seq_repaired}};
    seq_status_d[RSTAT_BAD_LSB+:MAX_SPARES]        = an_bad_mask & {MAX_SPARES{~seq_was_aborted}};
    seq_status_d[RSTAT_SUPERSEDED_LSB+:MAX_SPARES] = an_super_mask & {MAX_SPARES{seq_repaired}};
    if (seq_run_start_q) seq_status_d = {STATUS_W{1'b0}};
  end

  wm_gated_reg #(
      .WIDTH    (STATUS_W),
      .HAS_RESET(1)
  ) u_status (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (seq_run_start_q | seq_in_report),
      .d    (seq_status_d),
      .q    (seq_status_q)
  );

  wire seq_unused = |{an_bira_busy, an_tmap_groups};

  // Drive the engine, the analysis unit and the chain
  assign seq_eng_start     = seq_start_q;
  assign seq_eng_mask      = seq_mask;
  assign seq_eng_keep      = (seq_state_q == SQ_ENABLE) | seq_in_sub;
  assign seq_eng_cmd_only  = (seq_state_q == SQ_ENABLE) | (seq_state_q == SQ_RELEASE);
  assign seq_eng_skip_walk = seq_in_sub | (seq_state_q == SQ_RELEASE);
  assign seq_eng_halt      = seq_abort_q | (seq_in_sub & an_overflow & ~seq_spare_q);
  assign seq_iosel_group   = seq_group_open;
  assign seq_iosel_bit     = seq_bit_open;

  assign an_clear          = (seq_state_q == SQ_READ) & ch_ack;
  assign an_reload         = seq_state_q == SQ_RELOAD;
  assign an_seg            = ch_rdata;
  assign an_second         = seq_second_q;
  assign an_wr_kind        = seq_kind_q;
  assign an_spare_pass     = seq_spare_q;
  assign an_cell_valid     = seq_in_sub & seq_bit_phase & lag_fail;
  assign an_cell_row       = wm_shape_phys_row(SHAPE, seq_addr_ext);
  assign an_cell_io        = seq_io_q;
  assign an_bira_start     = seq_bira_start_q;

  assign ch_req            = (seq_state_q == SQ_READ) | seq_in_write;
  assign ch_write          = seq_in_write;
  assign ch_mem            = seq_mem_q;
  assign ch_wdata          = an_wdata;

  assign seq_busy          = seq_state_q != SQ_IDLE;
  assign seq_done          = seq_done_late_q;
  assign seq_aborted       = seq_abort_q;
  assign seq_report        = seq_report_q;
  assign seq_status        = seq_status_q;

endmodule
