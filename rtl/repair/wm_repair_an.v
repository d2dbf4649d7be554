// Repair analysis of one cluster

module wm_repair_an (
    clk,
    rst_n,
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
    an_super_mask
);

  parameter integer SHAPE = 0;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_repair.vh"

  localparam integer R = wm_shape_spare_rows(SHAPE);
  localparam integer C = wm_shape_spare_cols(SHAPE);
  localparam integer RW = wm_shape_row_w(SHAPE);
  localparam integer NS = R + C;
  localparam integer SEG_W = wm_seg_w(SHAPE);
  localparam integer NRE = R + R * C;
  localparam integer NPOS = NRE * C;
  localparam integer FLAGS_W = NS * SPF_FLAGS_W;
  localparam [SPF_FLAGS_W-1:0] FLAGS_TENTATIVE = (1 << SPF_VALID) | (1 << SPF_TEST);
  localparam [SPF_FLAGS_W-1:0] FLAGS_TEST = 1 << SPF_TEST;
  localparam integer GROUP_W = IO_IDX_W - 3;
  localparam integer LINE_ROW_W = $clog2(2 * R + 1);
  localparam integer LINE_IO_W = $clog2(2 * C + 1);

  input clk;
  input rst_n;
  input an_clear;
  input an_reload;
  input [SEG_MAX_W-1:0] an_seg;
  input an_second;
  output [MAX_GROUPS-1:0] an_tmap_groups;
  output an_has_unused;
  output an_second_ok;
  input [SEG_WR_W-1:0] an_wr_kind;
  output [SEG_MAX_W-1:0] an_wdata;
  input an_spare_pass;
  input an_cell_valid;
  input [MAX_ROW_W-1:0] an_cell_row;
  input [IO_IDX_W-1:0] an_cell_io;
  output an_overflow;
  output an_empty;
  input an_bira_start;
  output an_bira_busy;
  output an_bira_done;
  output an_bira_ok;
  output [MAX_SPARES-1:0] an_new_mask;
  output [MAX_SPARES-1:0] an_bad_mask;
  output [MAX_SPARES-1:0] an_super_mask;

  // Hold the segment, the analysis writing the new spares' lines over the addresses
  // The reload takes the addresses back from the chain's read data, which holds the segment as
  // read once the tentative segment is written, so a restore needs no second copy.
  wire                  seg_load = an_clear | an_reload;
  wire [   FLAGS_W-1:0] seg_flags_d;
  wire [   FLAGS_W-1:0] seg_flags_q;
  wire [        NS-1:0] seg_used;
  wire [      R*RW-1:0] seg_row_addr;
  wire [C*IO_IDX_W-1:0] seg_col_addr;
  wire [        NS-1:0] bira_wr;
  wire [      R*RW-1:0] bira_wr_row;
  wire [C*IO_IDX_W-1:0] bira_wr_io;
  genvar gk, gj;

  generate
    for (gk = 0; gk < R; gk = gk + 1) begin : g_row
      localparam integer LSB = wm_seg_row_lsb(SHAPE, gk);

      assign seg_flags_d[gk*SPF_FLAGS_W+:SPF_FLAGS_W] = an_seg[LSB+:SPF_FLAGS_W];
      assign seg_used[gk]                             = seg_flags_q[gk*SPF_FLAGS_W+SPF_VALID];

      wm_gated_reg #(
          .WIDTH    (RW),
          .HAS_RESET(0)
      ) u_addr (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (seg_load | bira_wr[gk]),
          .d    (seg_load ? an_seg[LSB+SPF_ADDR_LSB+:RW] : bira_wr_row[gk*RW+:RW]),
          .q    (seg_row_addr[gk*RW+:RW])
      );
    end

    for (gj = 0; gj < C; gj = gj + 1) begin : g_col
      localparam integer LSB = wm_seg_col_lsb(SHAPE, gj);

      assign seg_flags_d[(R+gj)*SPF_FLAGS_W+:SPF_FLAGS_W] = an_seg[LSB+:SPF_FLAGS_W];
      assign seg_used[R+gj] = seg_flags_q[(R+gj)*SPF_FLAGS_W+SPF_VALID];

      wm_gated_reg #(
          .WIDTH    (IO_IDX_W),
          .HAS_RESET(0)
      ) u_addr (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (seg_load | bira_wr[R+gj]),
          .d    (seg_load ? an_seg[LSB+SPF_ADDR_LSB+:IO_IDX_W] : bira_wr_io[gj*IO_IDX_W+:IO_IDX_W]),
          .q    (seg_col_addr[gj*IO_IDX_W+:IO_IDX_W])
      );
    end
  endgenerate

  wm_gated_reg #(
      .WIDTH    (FLAGS_W),
      .HAS_RESET(0)
  ) u_seg_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (an_clear),
      .d    (seg_flags_d),
      .q    (seg_flags_q)
  );

  // Test-map the unused spares on the lowest lines no used spare serves
  // The second mapping takes the free lines that follow the first mapping's. Both together
  // stay below 2*R rows and 2*C I/Os, so the line counters are that narrow.
  reg [LINE_ROW_W-1:0] tmap_next_row;
  reg [ LINE_IO_W-1:0] tmap_next_io;
  reg [      R*RW-1:0] tmap_row;
  reg [C*IO_IDX_W-1:0] tmap_io;
  reg [  IO_IDX_W-1:0] tmap_line_io;
  reg [MAX_GROUPS-1:0] tmap_groups;
  reg                  tmap_served;

  always @(*) begin : tmap_lines
    integer round, rs, step, other, cs, group;

    // Assign every loop index on every path, because an index that keeps its value
    // on one branch elaborates as a latch.
    round         = 0;
    rs            = 0;
    step          = 0;
    other         = 0;
    cs            = 0;
    group         = 0;
    tmap_served   = 1'b0;
    tmap_next_row = {LINE_ROW_W{1'b0}};
    tmap_row      = seg_row_addr;
    for (round = 0; round < 2; round = round + 1) begin
      for (rs = 0; rs < R; rs = rs + 1) begin
        if (!seg_used[rs]) begin
          for (step = 0; step < R; step = step + 1) begin
            tmap_served = 1'b0;
            for (other = 0; other < R; other = other + 1) begin
              tmap_served = tmap_served | (seg_used[other] &
                  (seg_row_addr[other*RW+:RW] == {{(RW - LINE_ROW_W) {1'b0}}, tmap_next_row}));
            end
            if (tmap_served) tmap_next_row = tmap_next_row + 1'b1;
          end
          if ((round == 1) == an_second) begin
            tmap_row[rs*RW+:RW] = {{(RW - LINE_ROW_W) {1'b0}}, tmap_next_row};
          end
          tmap_next_row = tmap_next_row + 1'b1;
        end
      end
    end
    tmap_next_io = {LINE_IO_W{1'b0}};
    tmap_io      = seg_col_addr;
    tmap_line_io = {IO_IDX_W{1'b0}};
    tmap_groups  = {MAX_GROUPS{1'b0}};
    for (round = 0; round < 2; round = round + 1) begin
      for (cs = 0; cs < C; cs = cs + 1) begin
        if (!seg_used[R+cs]) begin
          for (step = 0; step < C; step = step + 1) begin
            tmap_served = 1'b0;
            for (other = 0; other < C; other = other + 1) begin
              tmap_served = tmap_served | (seg_used[R+other] &
                  (seg_col_addr[other*IO_IDX_W+:IO_IDX_W] ==
                   {{(IO_IDX_W - LINE_IO_W) {1'b0}}, tmap_next_io}));
            end
            if (tmap_served) tmap_next_io = tmap_next_io + 1'b1;
          end
          tmap_line_io = {{(IO_IDX_W - LINE_IO_W) {1'b0}}, tmap_next_io};
          if ((round == 1) == an_second) tmap_io[cs*IO_IDX_W+:IO_IDX_W] = tmap_line_io;
          for (group = 0; group < MAX_GROUPS; group = group + 1) begin
            if (tmap_line_io[IO_IDX_W-1:3] == group[GROUP_W-1:0]) tmap_groups[group] = 1'b1;
          end
          tmap_next_io = tmap_next_io + 1'b1;
        end
      end
    end
  end

  // Pass cells to the CAM or the records, and probes while the analysis runs
  wire                bira_hold;
  wire [      RW-1:0] bira_cmp_row;
  wire [IO_IDX_W-1:0] bira_cmp_io;
  wire [      RW-1:0] s2_row;
  wire [IO_IDX_W-1:0] s2_io;
  wire                cell_take = an_cell_valid & ~an_clear & ~bira_hold;
  wire [      RW-1:0] cmp_row = bira_hold ? bira_cmp_row : an_cell_row[RW-1:0];
  wire [IO_IDX_W-1:0] cmp_io = bira_hold ? bira_cmp_io : an_cell_io;

  wm_gated_reg #(
      .WIDTH    (RW + IO_IDX_W),
      .HAS_RESET(0)
  ) u_s2_cell (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (an_cell_valid),
      .d    ({an_cell_row[RW-1:0], an_cell_io}),
      .q    ({s2_row, s2_io})
  );

  // Fail CAM
  wire [       NRE*RW-1:0] cam_ent_row;
  wire [NPOS*IO_IDX_W-1:0] cam_slot_io;
  wire [         NPOS-1:0] cam_slot_valid;
  wire [          NRE-1:0] cam_ent_must;
  wire [   C*IO_IDX_W-1:0] cam_col_io;
  wire [            C-1:0] cam_col_valid;
  wire [          NRE-1:0] cam_row_eq;
  wire [         NPOS-1:0] cam_slot_eq;
  wire [            C-1:0] cam_col_eq;

  wm_fail_cam #(
      .SHAPE(SHAPE)
  ) u_cam (
      .clk           (clk),
      .rst_n         (rst_n),
      .cam_clear     (an_clear),
      .cam_cell_valid(cell_take & ~an_spare_pass),
      .cmp_row       (cmp_row),
      .cmp_io        (cmp_io),
      .s2_row        (s2_row),
      .s2_io         (s2_io),
      .cam_overflow  (an_overflow),
      .cam_empty     (an_empty),
      .cam_ent_row   (cam_ent_row),
      .cam_slot_io   (cam_slot_io),
      .cam_slot_valid(cam_slot_valid),
      .cam_ent_must  (cam_ent_must),
      .cam_col_io    (cam_col_io),
      .cam_col_valid (cam_col_valid),
      .cam_row_eq_q  (cam_row_eq),
      .cam_slot_eq_q (cam_slot_eq),
      .cam_col_eq_q  (cam_col_eq)
  );

  // Spare records, every spare serving its used or test-mapped line
  wire [R*C*IO_IDX_W-1:0] rec_xrow_io;
  wire [         R*C-1:0] rec_xrow_valid;
  wire [      C*R*RW-1:0] rec_xcol_row;
  wire [         C*R-1:0] rec_xcol_valid;
  wire [          NS-1:0] rec_bad;
  wire [         R*C-1:0] rec_forbid;
  wire [         C*C-1:0] rec_eq_io;
  wire [         R*R-1:0] rec_eq_row;

  wm_spare_rec #(
      .SHAPE(SHAPE)
  ) u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_clear     (an_clear),
      .rec_cell_valid(cell_take & an_spare_pass),
      .cmp_row       (cmp_row),
      .cmp_io        (cmp_io),
      .s2_row        (s2_row),
      .s2_io         (s2_io),
      .rec_line_row  (tmap_row),
      .rec_line_io   (tmap_io),
      .rec_line_test (~seg_used),
      .rec_xrow_io   (rec_xrow_io),
      .rec_xrow_valid(rec_xrow_valid),
      .rec_xcol_row  (rec_xcol_row),
      .rec_xcol_valid(rec_xcol_valid),
      .rec_bad       (rec_bad),
      .rec_forbid    (rec_forbid),
      .rec_eq_io     (rec_eq_io),
      .rec_eq_row    (rec_eq_row)
  );

  // Redundancy analysis
  wire [NS-1:0] bira_new;
  wire [NS-1:0] bira_super;

  wm_bira #(
      .SHAPE(SHAPE)
  ) u_bira (
      .clk           (clk),
      .rst_n         (rst_n),
      .bira_clear    (an_clear),
      .bira_start    (an_bira_start),
      .cam_ent_row   (cam_ent_row),
      .cam_slot_io   (cam_slot_io),
      .cam_slot_valid(cam_slot_valid),
      .cam_ent_must  (cam_ent_must),
      .cam_col_io    (cam_col_io),
      .cam_col_valid (cam_col_valid),
      .cam_row_eq    (cam_row_eq),
      .cam_slot_eq   (cam_slot_eq),
      .cam_col_eq    (cam_col_eq),
      .rec_xrow_io   (rec_xrow_io),
      .rec_xrow_valid(rec_xrow_valid),
      .rec_xcol_row  (rec_xcol_row),
      .rec_xcol_valid(rec_xcol_valid),
      .rec_bad       (rec_bad),
      .rec_forbid    (rec_forbid),
      .rec_eq_io     (rec_eq_io),
      .rec_eq_row    (rec_eq_row),
      .seg_used      (seg_used),
      .seg_row_addr  (seg_row_addr),
      .seg_col_addr  (seg_col_addr),
      .bira_hold     (bira_hold),
      .bira_cmp_row  (bira_cmp_row),
      .bira_cmp_io   (bira_cmp_io),
      .bira_busy     (an_bira_busy),
      .bira_done     (an_bira_done),
      .bira_ok       (an_bira_ok),
      .bira_new      (bira_new),
      .bira_super    (bira_super),
      .bira_wr       (bira_wr),
      .bira_wr_row   (bira_wr_row),
      .bira_wr_io    (bira_wr_io)
  );

  // Build the written segment
  // A superseded spare keeps its PENDING bit while it waits for the verify rerun, so a restore
  // can put it back in service as it was.
  localparam [SPF_FLAGS_W-1:0] FLAGS_PENDING = 1 << SPF_PENDING;
  localparam [SPF_FLAGS_W-1:0] FLAGS_PROVEN = (1 << SPF_VALID) | (1 << SPF_PENDING);

  wire                 wr_tmap = an_wr_kind == SEG_WR_TMAP;
  wire [SEG_MAX_W-1:0] wdata_seg;

  function automatic [SPF_FLAGS_W-1:0] written_flags;
    input [SEG_WR_W-1:0] kind;
    input [SPF_FLAGS_W-1:0] flags;
    input used;
    input new_spare;
    input superseded;
    begin
      written_flags = flags;
      case (kind)
        SEG_WR_TMAP: if (!used) written_flags = FLAGS_TENTATIVE;
        SEG_WR_TENTATIVE: begin
          if (new_spare) written_flags = FLAGS_TENTATIVE;
          else if (superseded) written_flags = (flags & FLAGS_PENDING) | FLAGS_TEST;
        end
        SEG_WR_COMMIT: begin
          if (new_spare) written_flags = FLAGS_PROVEN;
          else if (superseded) written_flags = {SPF_FLAGS_W{1'b0}};
        end
        default:     written_flags = flags;
      endcase
    end
  endfunction

  generate
    for (gk = 0; gk < R; gk = gk + 1) begin : g_row_out
      localparam integer LSB = wm_seg_row_lsb(SHAPE, gk);
      wire [SPF_FLAGS_W-1:0] flags = seg_flags_q[gk*SPF_FLAGS_W+:SPF_FLAGS_W];
      wire [         RW-1:0] addr = seg_row_addr[gk*RW+:RW];

      assign wdata_seg[LSB+:SPF_FLAGS_W+RW] = {
        (wr_tmap && !seg_used[gk]) ? tmap_row[gk*RW+:RW] : addr,
        written_flags(an_wr_kind, flags, seg_used[gk], bira_new[gk], bira_super[gk])
      };
    end

    for (gj = 0; gj < C; gj = gj + 1) begin : g_col_out
      localparam integer LSB = wm_seg_col_lsb(SHAPE, gj);
      wire [SPF_FLAGS_W-1:0] flags = seg_flags_q[(R+gj)*SPF_FLAGS_W+:SPF_FLAGS_W];
      wire [   IO_IDX_W-1:0] addr = seg_col_addr[gj*IO_IDX_W+:IO_IDX_W];

      assign wdata_seg[LSB+:SPF_FLAGS_W+IO_IDX_W] = {
        (wr_tmap && !seg_used[R+gj]) ? tmap_io[gj*IO_IDX_W+:IO_IDX_W] : addr,
        written_flags(an_wr_kind, flags, seg_used[R+gj], bira_new[R+gj], bira_super[R+gj])
      };
    end

    if (SEG_W < SEG_MAX_W) begin : g_seg_pad
      wire unused_seg = &{1'b0, an_seg[SEG_MAX_W-1:SEG_W]};

      assign wdata_seg[SEG_MAX_W-1:SEG_W] = {(SEG_MAX_W - SEG_W) {1'b0}};
    end
  endgenerate

  // Place spare bits at their fixed mask positions
  function automatic [MAX_SPARES-1:0] spare_mask;
    input [NS-1:0] bits;
    begin
      spare_mask                    = {MAX_SPARES{1'b0}};
      spare_mask[R-1:0]             = bits[R-1:0];
      spare_mask[MAX_SPARE_ROWS+:C] = bits[R+:C];
    end
  endfunction

  generate
    if (RW < MAX_ROW_W) begin : g_row_pad
      wire unused_row = &{1'b0, an_cell_row[MAX_ROW_W-1:RW]};
    end
  endgenerate

  assign an_tmap_groups = tmap_groups;
  assign an_wdata       = wdata_seg;
  assign an_second_ok   = ~&seg_used[R-1:0] & ~&seg_used[R+:C];
  assign an_has_unused  = ~&seg_used;
  assign an_new_mask    = spare_mask(bira_new);
  assign an_bad_mask    = spare_mask(rec_bad);
  assign an_super_mask  = spare_mask(bira_super);

endmodule
