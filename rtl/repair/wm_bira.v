// Redundancy analysis

module wm_bira (
    clk,
    rst_n,
    bira_clear,
    bira_start,
    cam_ent_row,
    cam_slot_io,
    cam_slot_valid,
    cam_ent_must,
    cam_col_io,
    cam_col_valid,
    cam_row_eq,
    cam_slot_eq,
    cam_col_eq,
    rec_xrow_io,
    rec_xrow_valid,
    rec_xcol_row,
    rec_xcol_valid,
    rec_bad,
    rec_forbid,
    rec_eq_io,
    rec_eq_row,
    seg_used,
    seg_row_addr,
    seg_col_addr,
    bira_hold,
    bira_cmp_row,
    bira_cmp_io,
    bira_busy,
    bira_done,
    bira_ok,
    bira_new,
    bira_super,
    bira_wr,
    bira_wr_row,
    bira_wr_io
);

  parameter integer SHAPE = 0;

  `include "wm_shapes.vh"
  `include "wm_repair.vh"

  localparam integer R = wm_shape_spare_rows(SHAPE);
  localparam integer C = wm_shape_spare_cols(SHAPE);
  localparam integer RW = wm_shape_row_w(SHAPE);
  localparam integer NS = R + C;
  localparam integer NRE = R + R * C;
  localparam integer NPOS = NRE * C;
  localparam integer POS_W = $clog2(NPOS + 1);
  localparam integer CNT_W = 2;
  localparam integer NORD = wm_orders(R, C);
  localparam integer ORD_W = $clog2(NORD);
  localparam integer NPROBE = R * C + ((R > C) ? R : C);
  localparam [POS_W-1:0] SCAN_LAST = NPOS[POS_W-1:0] - 1'b1;
  localparam [POS_W-1:0] PROBE_LAST = NPROBE[POS_W-1:0] - 1'b1;
  localparam integer WRITE_END = NPOS + C - 1;
  localparam [POS_W-1:0] WRITE_LAST = WRITE_END[POS_W-1:0];
  localparam [POS_W-1:0] POS_NPOS = NPOS[POS_W-1:0];
  localparam integer NX = R * C;
  localparam [POS_W-1:0] SERVE_LAST = NX[POS_W-1:0] - 1'b1;
  localparam [ORD_W-1:0] ORD_LAST = NORD[ORD_W-1:0] - 1'b1;

  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_SCAN = 3'd1;
  localparam [ST_W-1:0] ST_PROBE = 3'd2;
  localparam [ST_W-1:0] ST_DRAIN = 3'd3;
  localparam [ST_W-1:0] ST_ACCEPT = 3'd4;
  localparam [ST_W-1:0] ST_WRITE = 3'd5;
  localparam [ST_W-1:0] ST_HOLD = 3'd6;
  localparam [ST_W-1:0] ST_SERVE = 3'd7;

  // Index casts
  // verilator lint_off UNUSEDSIGNAL
  function automatic [POS_W-1:0] pos_of;
    input integer value;
    pos_of = value[POS_W-1:0];
  endfunction

  function automatic [ORD_W-1:0] ord_of;
    input integer value;
    ord_of = value[ORD_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  input clk;
  input rst_n;
  input bira_clear;
  input bira_start;
  input [NRE*RW-1:0] cam_ent_row;
  input [NPOS*IO_IDX_W-1:0] cam_slot_io;
  input [NPOS-1:0] cam_slot_valid;
  input [NRE-1:0] cam_ent_must;
  input [C*IO_IDX_W-1:0] cam_col_io;
  input [C-1:0] cam_col_valid;
  input [NRE-1:0] cam_row_eq;
  input [NPOS-1:0] cam_slot_eq;
  input [C-1:0] cam_col_eq;
  input [R*C*IO_IDX_W-1:0] rec_xrow_io;
  input [R*C-1:0] rec_xrow_valid;
  input [C*R*RW-1:0] rec_xcol_row;
  input [C*R-1:0] rec_xcol_valid;
  input [NS-1:0] rec_bad;
  input [R*C-1:0] rec_forbid;
  input [C*C-1:0] rec_eq_io;
  input [R*R-1:0] rec_eq_row;
  input [NS-1:0] seg_used;
  input [R*RW-1:0] seg_row_addr;
  input [C*IO_IDX_W-1:0] seg_col_addr;
  output bira_hold;
  output [RW-1:0] bira_cmp_row;
  output [IO_IDX_W-1:0] bira_cmp_io;
  output bira_busy;
  output bira_done;
  output bira_ok;
  output [NS-1:0] bira_new;
  output [NS-1:0] bira_super;
  output [NS-1:0] bira_wr;
  output [R*RW-1:0] bira_wr_row;
  output [C*IO_IDX_W-1:0] bira_wr_io;

  // Number of orders of R rows and C columns
  function automatic integer wm_orders;
    input integer rows;
    input integer cols;
    integer v;
    integer b;
    integer ones;
    begin
      wm_orders = 0;
      for (v = 0; v < (1 << (rows + cols)); v = v + 1) begin
        ones = 0;
        for (b = 0; b < rows + cols; b = b + 1) ones = ones + ((v >> b) & 1);
        if (ones == cols) wm_orders = wm_orders + 1;
      end
    end
  endfunction

  // Steps of an order, rows before columns, bit i set for a column at step i
  function automatic [3:0] wm_order_seq;
    input integer index;
    integer v;
    integer b;
    integer ones;
    integer seen;
    begin
      wm_order_seq = 4'b0000;
      seen         = 0;
      for (v = 0; v < (1 << NS); v = v + 1) begin
        ones = 0;
        for (b = 0; b < NS; b = b + 1) ones = ones + ((v >> b) & 1);
        if (ones == C) begin
          if (seen == index) begin
            for (b = 0; b < NS; b = b + 1) wm_order_seq[b] = ((v >> (NS - 1 - b)) & 1) == 1;
          end
          seen = seen + 1;
        end
      end
    end
  endfunction

  function automatic [CNT_W-1:0] ones_of;
    input [NRE-1:0] vec;
    integer b;
    begin
      ones_of = {CNT_W{1'b0}};
      for (b = 0; b < NRE; b = b + 1) ones_of = ones_of + {{(CNT_W - 1) {1'b0}}, vec[b]};
    end
  endfunction

  // State
  reg [ST_W-1:0] bira_state_q;
  reg [POS_W-1:0] bira_cnt_q;
  reg [POS_W-1:0] bira_step_q;
  reg bira_scan_live_q;
  reg bira_probe_live_q;
  reg [ORD_W-1:0] bira_ord_q;
  reg [1:0] acc_step_q;
  reg [CNT_W-1:0] bira_rows_left_q;
  reg [CNT_W-1:0] bira_cols_left_q;
  reg bira_done_q;
  reg bira_ok_q;
  reg [NS-1:0] bira_new_q;
  reg [NX-1:0] bira_xunc_row_q;
  reg [NX-1:0] bira_xunc_col_q;
  reg [R-1:0] bira_sup_row_q;
  reg [C-1:0] bira_sup_col_q;

  wire bira_in_idle = bira_state_q == ST_IDLE;
  wire bira_in_scan = bira_state_q == ST_SCAN;
  wire bira_in_probe = bira_state_q == ST_PROBE;
  wire bira_in_accept = bira_state_q == ST_ACCEPT;
  wire bira_in_write = bira_state_q == ST_WRITE;
  wire bira_in_serve = bira_state_q == ST_SERVE;
  wire bira_go = bira_in_idle & bira_start;

  // Count spares and must-repair lines
  wire [R-1:0] bira_avail_row = ~seg_used[R-1:0] & ~rec_bad[R-1:0];
  wire [C-1:0] bira_avail_col = ~seg_used[R+:C] & ~rec_bad[R+:C];
  wire [CNT_W-1:0] bira_avail_rows = ones_of({{(NRE - R) {1'b0}}, bira_avail_row});
  wire [CNT_W-1:0] bira_avail_cols = ones_of({{(NRE - C) {1'b0}}, bira_avail_col});
  wire [CNT_W-1:0] bira_must_rows = ones_of(cam_ent_must);
  wire [CNT_W-1:0] bira_must_cols = ones_of({{(NRE - C) {1'b0}}, cam_col_valid});
  wire bira_must_fit = (bira_must_rows <= bira_avail_rows) & (bira_must_cols <= bira_avail_cols);

  // Feed the CAM compare, one scanned cell or probe per cycle
  reg [RW-1:0] bira_cmp_row;
  reg [IO_IDX_W-1:0] bira_cmp_io;
  reg bira_step_valid;

  always @(*) begin : bira_feed
    integer e, c, cs, i, rs;

    // Assign every loop index on every path, because an index that keeps its value
    // on one branch elaborates as a latch.
    e            = 0;
    c            = 0;
    cs           = 0;
    i            = 0;
    rs           = 0;
    bira_cmp_row = {RW{1'b0}};
    bira_cmp_io  = {IO_IDX_W{1'b0}};
    if (bira_in_scan | bira_in_write) begin
      for (e = 0; e < NRE; e = e + 1) begin
        for (c = 0; c < C; c = c + 1) begin
          if (bira_cnt_q == pos_of(e * C + c)) begin
            bira_cmp_row = cam_ent_row[e*RW+:RW];
            bira_cmp_io  = cam_slot_io[(e*C+c)*IO_IDX_W+:IO_IDX_W];
          end
        end
      end
      for (cs = 0; cs < C; cs = cs + 1) begin
        if (bira_cnt_q == pos_of(NPOS + cs)) bira_cmp_io = cam_col_io[cs*IO_IDX_W+:IO_IDX_W];
      end
    end else begin
      for (i = 0; i < C * R; i = i + 1) begin
        if (bira_cnt_q == pos_of(i)) bira_cmp_row = rec_xcol_row[i*RW+:RW];
      end
      for (rs = 0; rs < R; rs = rs + 1) begin
        if (bira_cnt_q == pos_of(C * R + rs)) bira_cmp_row = seg_row_addr[rs*RW+:RW];
      end
      for (i = 0; i < R * C; i = i + 1) begin
        if (bira_cnt_q == pos_of(i)) bira_cmp_io = rec_xrow_io[i*IO_IDX_W+:IO_IDX_W];
      end
      for (cs = 0; cs < C; cs = cs + 1) begin
        if (bira_cnt_q == pos_of(R * C + cs)) bira_cmp_io = seg_col_addr[cs*IO_IDX_W+:IO_IDX_W];
      end
    end
  end

  // Decode the scanned position once for every order
  reg [NPOS-1:0] bira_pos_hot;
  reg [ NRE-1:0] bira_ent_hot;

  always @(*) begin : bira_step
    integer p;

    for (p = 0; p < NPOS; p = p + 1) bira_pos_hot[p] = bira_step_q == pos_of(p);
    for (p = 0; p < NRE; p = p + 1) bira_ent_hot[p] = |bira_pos_hot[p*C+:C];
    bira_step_valid = bira_scan_live_q & (|(bira_pos_hot & cam_slot_valid));
  end

  // Run every order in parallel
  wire [      NORD-1:0] ord_cover;
  wire [NORD*CNT_W-1:0] ord_rows_used;
  wire [NORD*CNT_W-1:0] ord_cols_used;
  wire [      NORD-1:0] ord_row_hit;
  wire [      NORD-1:0] ord_io_hit;
  genvar go;

  generate
    for (go = 0; go < NORD; go = go + 1) begin : g_ord
      wm_bira_order #(
          .SHAPE(SHAPE),
          .SEQ  (wm_order_seq(go))
      ) u_ord (
          .clk          (clk),
          .rst_n        (rst_n),
          .ord_init     (bira_go),
          .ord_step     (bira_step_valid),
          .ord_ent_hot  (bira_ent_hot),
          .ord_pos_hot  (bira_pos_hot),
          .ord_rows_left(bira_rows_left_q),
          .ord_cols_left(bira_cols_left_q),
          .ord_row_eq   (cam_row_eq),
          .ord_slot_eq  (cam_slot_eq),
          .ord_cover    (ord_cover[go]),
          .ord_rows_used(ord_rows_used[go*CNT_W+:CNT_W]),
          .ord_cols_used(ord_cols_used[go*CNT_W+:CNT_W]),
          .ord_row_hit  (ord_row_hit[go]),
          .ord_io_hit   (ord_io_hit[go])
      );
    end
  endgenerate

  // Select the order under test
  reg             sel_cover;
  reg [CNT_W-1:0] sel_rows_used;
  reg [CNT_W-1:0] sel_cols_used;
  reg             sel_row_hit;
  reg             sel_io_hit;

  always @(*) begin : bira_select
    integer o;

    sel_cover     = 1'b0;
    sel_rows_used = {CNT_W{1'b0}};
    sel_cols_used = {CNT_W{1'b0}};
    sel_row_hit   = 1'b0;
    sel_io_hit    = 1'b0;
    for (o = 0; o < NORD; o = o + 1) begin
      if (bira_ord_q == ord_of(o)) begin
        sel_cover     = ord_cover[o];
        sel_rows_used = ord_rows_used[o*CNT_W+:CNT_W];
        sel_cols_used = ord_cols_used[o*CNT_W+:CNT_W];
        sel_row_hit   = ord_row_hit[o];
        sel_io_hit    = ord_io_hit[o];
      end
    end
  end

  // Probe crossing lines and used spares against the order's lines
  // A probe writes every flag, so nothing is cleared between orders. The accepted order
  // leaves its serving slots here for the write.
  wire          bira_row_member = sel_row_hit | (|(cam_row_eq & cam_ent_must));
  wire          bira_io_member = sel_io_hit | (|(cam_col_eq & cam_col_valid));
  wire          acc_found;
  wire [NX-1:0] acc_serve_io;
  wire [NX-1:0] acc_serve_row;

  always @(posedge clk) begin : bira_probe
    integer i, rs, cs;

    if (bira_in_accept & acc_found) begin
      bira_xunc_row_q <= acc_serve_io;
      bira_xunc_col_q <= acc_serve_row;
    end else if (bira_probe_live_q) begin
      for (i = 0; i < NX; i = i + 1) begin
        if (bira_step_q == pos_of(i)) begin
          bira_xunc_row_q[i] <= rec_xrow_valid[i] & ~bira_io_member;
          bira_xunc_col_q[i] <= rec_xcol_valid[i] & ~bira_row_member;
        end
      end
      for (rs = 0; rs < R; rs = rs + 1) begin
        if (bira_step_q == pos_of(NX + rs)) bira_sup_row_q[rs] <= seg_used[rs] & bira_row_member;
      end
      for (cs = 0; cs < C; cs = cs + 1) begin
        if (bira_step_q == pos_of(NX + cs)) bira_sup_col_q[cs] <= seg_used[R+cs] & bira_io_member;
      end
    end
  end

  // Try the physical assignments of the order
  wire [NS-1:0] acc_new;

  wm_bira_assign #(
      .SHAPE(SHAPE)
  ) u_assign (
      .asg_step     (acc_step_q),
      .asg_cover    (sel_cover),
      .asg_rows_used(sel_rows_used),
      .asg_cols_used(sel_cols_used),
      .asg_must_rows(bira_must_rows),
      .asg_must_cols(bira_must_cols),
      .asg_avail    ({bira_avail_col, bira_avail_row}),
      .asg_used     (seg_used),
      .asg_sup      ({bira_sup_col_q, bira_sup_row_q}),
      .asg_forbid   (rec_forbid),
      .asg_xunc_row (bira_xunc_row_q),
      .asg_xunc_col (bira_xunc_col_q),
      .asg_eq_io    (rec_eq_io),
      .asg_eq_row   (rec_eq_row),
      .asg_found    (acc_found),
      .asg_new      (acc_new),
      .asg_serve_io (acc_serve_io),
      .asg_serve_row(acc_serve_row)
  );


  // Write the winning lines in a second scan, lower spares on lower lines
  // Each position is fed twice, so its value is still on the compare bus when its matches
  // come back. A column line shows at every slot of its I/O and is taken once.
  reg                   wr_phase_q;
  reg                   wr_seen;
  reg  [     CNT_W-1:0] wr_rows_done_q;
  reg  [     CNT_W-1:0] wr_cols_done_q;
  reg                   wr_row_slot;
  reg                   wr_ent_valid;
  reg                   wr_slot_valid;
  reg  [         R-1:0] wr_row_first;
  reg  [         C-1:0] wr_col_first;
  reg  [      R*RW-1:0] bira_wr_row;
  reg  [C*IO_IDX_W-1:0] bira_wr_io;
  reg  [        NS-1:0] bira_wr;

  wire                  wr_live = bira_in_write & wr_phase_q;
  wire [     CNT_W-1:0] wr_rows_new = ones_of({{(NRE - R) {1'b0}}, bira_new_q[R-1:0]});
  wire [     CNT_W-1:0] wr_cols_new = ones_of({{(NRE - C) {1'b0}}, bira_new_q[R+:C]});
  wire                  wr_on_col_entry = bira_cnt_q >= POS_NPOS;

  always @(*) begin : wr_view
    integer e, c, cs, rs;

    wr_row_slot   = 1'b0;
    wr_ent_valid  = 1'b0;
    wr_slot_valid = 1'b0;
    for (e = 0; e < NRE; e = e + 1) begin
      for (c = 0; c < C; c = c + 1) begin
        if (bira_cnt_q == pos_of(e * C + c)) begin
          wr_row_slot   = c == 0;
          wr_ent_valid  = cam_ent_must[e] | (|cam_slot_valid[e*C+:C]);
          wr_slot_valid = cam_slot_valid[e*C+c];
        end
      end
    end
    for (cs = 0; cs < C; cs = cs + 1) begin
      if (bira_cnt_q == pos_of(NPOS + cs)) wr_slot_valid = cam_col_valid[cs];
    end
    wr_seen = 1'b0;
    for (rs = 0; rs < R; rs = rs + 1) begin
      wr_row_first[rs] = bira_new_q[rs] & ~wr_seen;
      wr_seen          = wr_seen | bira_new_q[rs];
    end
    wr_seen = 1'b0;
    for (cs = 0; cs < C; cs = cs + 1) begin
      wr_col_first[cs] = bira_new_q[R+cs] & ~wr_seen;
      wr_seen          = wr_seen | bira_new_q[R+cs];
    end
  end

  wire wr_row_line = wr_live & ~wr_on_col_entry & wr_row_slot & wr_ent_valid &
      (sel_row_hit | (|(cam_row_eq & cam_ent_must))) & (wr_rows_done_q != wr_rows_new);
  wire wr_col_line = wr_live & wr_slot_valid & (wr_on_col_entry | sel_io_hit) &
      (wr_cols_done_q != wr_cols_new);
  wire wr_row_second = wr_rows_done_q != {CNT_W{1'b0}};
  wire wr_col_second = wr_cols_done_q != {CNT_W{1'b0}};
  wire wr_row_below = bira_cmp_row < seg_row_addr[0+:RW];
  wire wr_col_below = bira_cmp_io < seg_col_addr[0+:IO_IDX_W];
  wire wr_col_repeat = wr_col_second & (bira_cmp_io == seg_col_addr[0+:IO_IDX_W]);

  // Pick the serving lines from the records, one slot per cycle
  reg wr_serve_row;
  reg wr_serve_col;

  always @(*) begin : wr_serve
    integer i;

    wr_serve_row = 1'b0;
    wr_serve_col = 1'b0;
    for (i = 0; i < NX; i = i + 1) begin
      if (bira_cnt_q == pos_of(i)) begin
        wr_serve_row = bira_in_serve & bira_xunc_col_q[i];
        wr_serve_col = bira_in_serve & bira_xunc_row_q[i];
      end
    end
  end

  // Place the first line on the lowest new spare, and a lower second line below it
  wire wr_row_take = wr_row_line | wr_serve_row;
  wire wr_col_take = (wr_col_line & ~wr_col_repeat) | wr_serve_col;
  genvar gs;

  always @(*) begin
    bira_wr = {NS{1'b0}};
    if (wr_row_take)
      bira_wr[R-1:0] = wr_row_second ? ~wr_row_first | {R{wr_row_below}} : wr_row_first;
    if (wr_col_take)
      bira_wr[R+:C] = wr_col_second ? ~wr_col_first | {C{wr_col_below}} : wr_col_first;
  end

  generate
    for (gs = 0; gs < R; gs = gs + 1) begin : g_wr_row
      if (gs == 0) begin : g_low
        always @(*) bira_wr_row[0+:RW] = bira_cmp_row;
      end else begin : g_high
        always @(*) begin
          bira_wr_row[gs*RW+:RW] = (wr_row_second & wr_row_below) ? seg_row_addr[0+:RW] : bira_cmp_row;
        end
      end
    end

    for (gs = 0; gs < C; gs = gs + 1) begin : g_wr_col
      if (gs == 0) begin : g_low
        always @(*) bira_wr_io[0+:IO_IDX_W] = bira_cmp_io;
      end else begin : g_high
        always @(*) begin
          bira_wr_io[gs*IO_IDX_W+:IO_IDX_W] = (wr_col_second & wr_col_below) ?
              seg_col_addr[0+:IO_IDX_W] : bira_cmp_io;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_phase_q     <= 1'b0;
      wr_rows_done_q <= {CNT_W{1'b0}};
      wr_cols_done_q <= {CNT_W{1'b0}};
    end else if (bira_in_accept) begin
      wr_phase_q     <= 1'b0;
      wr_rows_done_q <= {CNT_W{1'b0}};
      wr_cols_done_q <= {CNT_W{1'b0}};
    end else if (bira_in_write | bira_in_serve) begin
      wr_phase_q <= ~wr_phase_q;
      if (wr_row_take) wr_rows_done_q <= wr_rows_done_q + 1'b1;
      if (wr_col_take) wr_cols_done_q <= wr_cols_done_q + 1'b1;
    end
  end

  // Sequence the analysis
  wire bira_acc_last = acc_step_q == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_state_q      <= ST_IDLE;
      bira_scan_live_q  <= 1'b0;
      bira_probe_live_q <= 1'b0;
      bira_done_q       <= 1'b0;
      bira_ok_q         <= 1'b0;
    end else if (bira_clear) begin
      bira_state_q      <= ST_IDLE;
      bira_scan_live_q  <= 1'b0;
      bira_probe_live_q <= 1'b0;
      bira_done_q       <= 1'b0;
      bira_ok_q         <= 1'b0;
    end else begin
      bira_scan_live_q  <= bira_in_scan;
      bira_probe_live_q <= bira_in_probe;
      bira_done_q       <= 1'b0;
      case (bira_state_q)
        ST_IDLE: begin
          if (bira_start) begin
            if (bira_must_fit) begin
              bira_state_q <= ST_SCAN;
            end else begin
              bira_state_q <= ST_HOLD;
              bira_done_q  <= 1'b1;
            end
          end
        end
        ST_SCAN: begin
          if (bira_cnt_q == SCAN_LAST) bira_state_q <= ST_PROBE;
        end
        ST_PROBE: begin
          if (bira_cnt_q == PROBE_LAST) bira_state_q <= ST_DRAIN;
        end
        ST_DRAIN: begin
          bira_state_q <= ST_ACCEPT;
        end
        ST_ACCEPT: begin
          if (acc_found) begin
            bira_state_q <= ST_WRITE;
          end else if (bira_acc_last && bira_ord_q == ORD_LAST) begin
            bira_state_q <= ST_HOLD;
            bira_done_q  <= 1'b1;
          end else if (bira_acc_last) begin
            bira_state_q <= ST_PROBE;
          end
        end
        ST_WRITE: begin
          if (wr_phase_q) begin
            if (bira_cnt_q == WRITE_LAST) begin
              bira_state_q <= ST_SERVE;
            end
          end
        end
        ST_SERVE: begin
          if (bira_cnt_q == SERVE_LAST) begin
            bira_ok_q    <= 1'b1;
            bira_done_q  <= 1'b1;
            bira_state_q <= ST_HOLD;
          end
        end
        default: begin
          bira_state_q <= ST_HOLD;
        end
      endcase
    end
  end

  // Keep the accepted spares, which count only once bira_ok_q is set
  always @(posedge clk) begin
    if (bira_in_accept & acc_found) bira_new_q <= acc_new;
  end

  // Step the counters, which every start loads
  wire bira_cnt_wrap = (bira_in_scan & (bira_cnt_q == SCAN_LAST)) | bira_in_accept |
      (bira_in_write & wr_phase_q & (bira_cnt_q == WRITE_LAST));
  wire bira_cnt_step = bira_in_scan | bira_in_probe | bira_in_serve | (bira_in_write & wr_phase_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_cnt_q  <= {POS_W{1'b0}};
      bira_ord_q  <= {ORD_W{1'b0}};
      bira_step_q <= {POS_W{1'b0}};
      acc_step_q  <= 2'd0;
    end else begin
      if (bira_go) begin
        bira_cnt_q <= {POS_W{1'b0}};
        bira_ord_q <= {ORD_W{1'b0}};
      end else begin
        if (bira_cnt_wrap) bira_cnt_q <= {POS_W{1'b0}};
        else if (bira_cnt_step) bira_cnt_q <= bira_cnt_q + 1'b1;
        if (bira_in_accept & ~acc_found & bira_acc_last) bira_ord_q <= bira_ord_q + 1'b1;
      end
      if (bira_in_scan | bira_in_probe) bira_step_q <= bira_cnt_q;
      if (bira_in_accept) acc_step_q <= acc_step_q + 1'b1;
      else acc_step_q <= 2'd0;
    end
  end

  // Take the spares left after the must-repair lines
  always @(posedge clk) begin
    if (bira_go) begin
      bira_rows_left_q <= bira_avail_rows - bira_must_rows;
      bira_cols_left_q <= bira_avail_cols - bira_must_cols;
    end
  end

  assign bira_hold  = ~bira_in_idle;
  assign bira_busy  = ~bira_in_idle & (bira_state_q != ST_HOLD);
  assign bira_done  = bira_done_q;
  assign bira_ok    = bira_ok_q;
  assign bira_new   = bira_new_q & {NS{bira_ok_q}};

  // The accepted order's probe flags hold until the next start, so they name the superseded
  // spares.
  assign bira_super = {bira_sup_col_q, bira_sup_row_q} & {NS{bira_ok_q}};

endmodule
