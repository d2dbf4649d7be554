// Repair sequencer segment checkers

module wm_repair_seq_sva #(
    parameter int SHAPE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic ch_req,
    input logic ch_write,
    input logic ch_ack,
    input logic [43:0] ch_wdata,
    input logic [43:0] ch_rdata,
    input logic an_clear,
    input logic an_reload,
    input logic an_second,
    input logic [3:0] an_new_mask,
    input logic [3:0] an_super_mask,
    input logic [1:0] kind,
    input logic [1:0] phase,
    input logic [6:0] io,
    input logic sub_start,
    input logic [3:0] state,
    input logic go,
    input logic stop_req,
    input logic aborted,
    input logic picked,
    input logic [2:0] outcome
);

  `include "wm_shapes.vh"
  `include "wm_repair.vh"

  localparam int R = wm_shape_spare_rows(SHAPE);
  localparam int C = wm_shape_spare_cols(SHAPE);
  localparam int RW = wm_shape_row_w(SHAPE);
  localparam int NS = R + C;
  localparam int SEG_W = wm_seg_w(SHAPE);

  // Write kinds and phases of the sequencer
  localparam logic [1:0] KIND_TMAP = 2'd0;
  localparam logic [1:0] KIND_RESTORE = 2'd1;
  localparam logic [1:0] KIND_TENTATIVE = 2'd2;
  localparam logic [1:0] KIND_COMMIT = 2'd3;
  localparam logic [1:0] PHASE_GROUP = 2'd0;

  // Sequencer states
  localparam logic [3:0] STATE_IDLE = 4'd0;
  localparam logic [3:0] STATE_NEXT = 4'd1;
  localparam logic [3:0] STATE_ENABLE = 4'd2;
  localparam logic [3:0] STATE_READ = 4'd3;
  localparam logic [3:0] STATE_MAP = 4'd4;
  localparam logic [3:0] STATE_WRITE = 4'd5;
  localparam logic [3:0] STATE_SCAN = 4'd6;
  localparam logic [3:0] STATE_SUB = 4'd7;
  localparam logic [3:0] STATE_CHECK = 4'd8;
  localparam logic [3:0] STATE_BIRA = 4'd9;
  localparam logic [3:0] STATE_RELEASE = 4'd10;
  localparam logic [3:0] STATE_REPORT = 4'd11;
  localparam logic [3:0] STATE_RELOAD = 4'd12;

  function automatic string state_name(logic [3:0] value);
    case (value)
      STATE_IDLE: return "IDLE";
      STATE_NEXT: return "NEXT";
      STATE_ENABLE: return "ENABLE";
      STATE_READ: return "READ";
      STATE_MAP: return "MAP";
      STATE_WRITE: return "WRITE";
      STATE_SCAN: return "SCAN";
      STATE_SUB: return "SUB";
      STATE_CHECK: return "CHECK";
      STATE_BIRA: return "BIRA";
      STATE_RELEASE: return "RELEASE";
      STATE_REPORT: return "REPORT";
      STATE_RELOAD: return "RELOAD";
      default: return $sformatf("0x%0h", value);
    endcase
  endfunction

  typedef logic [SEG_W-1:0] seg_t;

  function automatic int lsb_of(int spare);
    return (spare < R) ? wm_seg_row_lsb(SHAPE, spare) : wm_seg_col_lsb(SHAPE, spare - R);
  endfunction

  function automatic int addr_w_of(int spare);
    return (spare < R) ? RW : IO_IDX_W;
  endfunction

  function automatic logic [2:0] flags_of(seg_t seg, int spare);
    return seg[lsb_of(spare)+:3];
  endfunction

  function automatic int addr_of(seg_t seg, int spare);
    int value;
    value = 0;
    for (int b = 0; b < addr_w_of(spare); b++) value |= int'(seg[lsb_of(spare)+3+b]) << b;
    return value;
  endfunction

  function automatic seg_t with_field(seg_t seg, int spare, logic [2:0] flags, int addr);
    seg_t result;
    result = seg;
    result[lsb_of(spare)+:3] = flags;
    for (int b = 0; b < addr_w_of(spare); b++) result[lsb_of(spare)+3+b] = addr[b];
    return result;
  endfunction

  function automatic int mask_bit(int spare);
    return (spare < R) ? spare : MAX_SPARE_ROWS + spare - R;
  endfunction

  // Keep the segment as read, the first mapping and the tentative segment
  seg_t read_q, tentative_q;
  logic [1:0] last_kind_q;

  always_ff @(posedge clk) begin
    if (an_clear) begin
      read_q      <= ch_rdata[SEG_W-1:0];
      last_kind_q <= KIND_RESTORE;
    end
    if (ch_req && ch_write && ch_ack) begin
      last_kind_q <= kind;
      if (kind == KIND_TENTATIVE) tentative_q <= ch_wdata[SEG_W-1:0];
    end
  end

  // Compute both test mappings from the segment as read
  // Free lines of a kind are taken in ascending order, the second mapping after the first.
  seg_t map_first, map_second, restore_flags_only;
  logic [15:0] second_groups;
  logic row_unused, col_unused;

  always_comb begin
    int line, taken;
    map_first     = read_q;
    map_second    = read_q;
    second_groups = '0;
    row_unused    = 1'b0;
    col_unused    = 1'b0;
    for (int kind_index = 0; kind_index < 2; kind_index++) begin
      int first, count;
      first = (kind_index == 0) ? 0 : R;
      count = (kind_index == 0) ? R : C;
      line  = 0;
      for (int round = 0; round < 2; round++) begin
        for (int s = first; s < first + count; s++) begin
          if (flags_of(read_q, s)[SPF_VALID]) continue;
          if (kind_index == 0) row_unused = 1'b1;
          else col_unused = 1'b1;
          do begin
            taken = 0;
            for (int o = first; o < first + count; o++) begin
              if (flags_of(read_q, o)[SPF_VALID] && addr_of(read_q, o) == line) taken = 1;
            end
            if (taken != 0) line++;
          end while (taken != 0);
          if (round == 0) map_first = with_field(map_first, s, 3'b101, line);
          else map_second = with_field(map_second, s, 3'b101, line);
          if (kind_index == 1) second_groups[line/IO_GROUP_W] = 1'b1;
          line++;
        end
      end
    end
  end

  // Derive the tentative and final segments from the analysis masks
  seg_t tentative_exp, commit_exp;

  always_comb begin
    tentative_exp = read_q;
    commit_exp    = read_q;
    for (int s = 0; s < NS; s++) begin
      logic [2:0] flags;
      flags = flags_of(read_q, s);
      if (an_new_mask[mask_bit(s)]) begin
        tentative_exp = with_field(tentative_exp, s, 3'b101, addr_of(ch_wdata[SEG_W-1:0], s));
        commit_exp    = with_field(commit_exp, s, 3'b011, addr_of(tentative_q, s));
      end else if (an_super_mask[mask_bit(s)]) begin
        tentative_exp = with_field(tentative_exp, s, {1'b1, flags[SPF_PENDING], 1'b0},
                                   addr_of(read_q, s));
        commit_exp = with_field(commit_exp, s, 3'b000, addr_of(read_q, s));
      end
    end
  end

  // Compare only the flags of a restore that follows a final write
  always_comb begin
    restore_flags_only = ch_wdata[SEG_W-1:0];
    for (int s = 0; s < NS; s++) begin
      restore_flags_only = with_field(restore_flags_only, s, flags_of(ch_wdata[SEG_W-1:0], s),
                                      addr_of(read_q, s));
    end
  end

  wire writing = ch_req && ch_write;

  // Record where each stop lands, read by the tests
  // A stop lands in the first cycle the sequencer takes it. An abort is a one-cycle pulse and a
  // hold a level, so only the cycle that sets the sequencer's abort flag counts. A stop in IDLE
  // counts only beside the start of a repair phase, the one idle cycle that takes it.
  wire stop_lands = stop_req && !aborted && (go || state != STATE_IDLE);
  logic [3:0] stop_state;
  int unsigned stop_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_state <= STATE_IDLE;
      stop_count <= 0;
    end else if (stop_lands) begin
      stop_state <= state;
      stop_count <= stop_count + 1;
    end
  end

  // Track a picked memory until its report
  logic unreported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unreported_q <= 1'b0;
    else if (state == STATE_NEXT && picked) unreported_q <= 1'b1;
    else if (state == STATE_REPORT) unreported_q <= 1'b0;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_picked_memory_reported :
  assert property (state == STATE_IDLE |-> !unreported_q)
  else $error("repair phase ended without reporting a memory it picked");

  a_stop_at_pick_aborts :
  assert property (state == STATE_NEXT && picked && (stop_req || aborted) |=>
      state == STATE_REPORT && outcome == OUTCOME_ABORTED)
  else $error("stop at the pick of a memory gives state %s, outcome %0d", state_name(state), outcome);

  a_first_mapping :
  assert property (writing && kind == KIND_TMAP && !an_second |-> ch_wdata[SEG_W-1:0] == map_first)
  else $error("first test mapping %h, expected %h", ch_wdata[SEG_W-1:0], map_first);

  a_second_mapping :
  assert property (writing && kind == KIND_TMAP && an_second |->
      row_unused && col_unused && ch_wdata[SEG_W-1:0] == map_second)
  else $error("second test mapping %h, expected %h", ch_wdata[SEG_W-1:0], map_second);

  a_second_groups :
  assert property (sub_start && an_second && phase == PHASE_GROUP |-> second_groups[io[6:3]])
  else $error("second mapping runs group %0d", io[6:3]);

  a_restore_as_read :
  assert property (writing && kind == KIND_RESTORE && last_kind_q != KIND_COMMIT |->
      ch_wdata[SEG_W-1:0] == read_q)
  else $error("restore %h, segment as read %h", ch_wdata[SEG_W-1:0], read_q);

  a_restore_flags_after_commit :
  assert property (writing && kind == KIND_RESTORE && last_kind_q == KIND_COMMIT |->
      restore_flags_only == read_q)
  else $error("restore after the final write %h, segment as read %h", ch_wdata[SEG_W-1:0], read_q);

  a_tentative :
  assert property (writing && kind == KIND_TENTATIVE |-> ch_wdata[SEG_W-1:0] == tentative_exp)
  else $error("tentative segment %h, expected %h", ch_wdata[SEG_W-1:0], tentative_exp);

  a_commit :
  assert property (writing && kind == KIND_COMMIT |-> ch_wdata[SEG_W-1:0] == commit_exp)
  else $error("final segment %h, expected %h", ch_wdata[SEG_W-1:0], commit_exp);

  a_reload_from_window :
  assert property (an_reload |-> ch_rdata[SEG_W-1:0] == read_q && !ch_req)
  else $error("reload sees %h, segment as read %h", ch_rdata[SEG_W-1:0], read_q);

  c_second_mapping :
  cover property (writing && kind == KIND_TMAP && an_second);

  c_reload :
  cover property (an_reload);

endmodule

bind wm_repair_seq wm_repair_seq_sva #(
    .SHAPE(SHAPE)
) u_repair_seq_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ch_req       (ch_req),
    .ch_write     (ch_write),
    .ch_ack       (ch_ack),
    .ch_wdata     (ch_wdata),
    .ch_rdata     (ch_rdata),
    .an_clear     (an_clear),
    .an_reload    (an_reload),
    .an_second    (an_second),
    .an_new_mask  (an_new_mask),
    .an_super_mask(an_super_mask),
    .kind         (seq_kind_q),
    .phase        (seq_phase_q),
    .io           (seq_io_q),
    .sub_start    (seq_start_q && seq_in_sub),
    .state        (seq_state_q),
    .go           (seq_go),
    .stop_req     (seq_stop_req),
    .aborted      (seq_abort_q),
    .picked       (seq_fail_ext[seq_mem_q]),
    .outcome      (seq_outcome_q)
);
