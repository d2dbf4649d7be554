// Diagnosis FIFO proof harness

module wm_diag_check #(
    parameter int NMEM = 2,
    parameter int AW   = 8
) (
    input logic            clk,
    input logic            rst_n,
    input logic            run_start,
    input logic            batch_start,
    input logic            cfg_stop_on_fail,
    input logic [    15:0] cfg_diag_start,
    input logic [     4:0] lag_elem,
    input logic [     2:0] lag_op,
    input logic [  AW-1:0] lag_addr,
    input logic [NMEM-1:0] lag_fail_map,
    input logic [NMEM-1:0] ret_fail,
    input logic            eng_stopped,
    input logic            fifo_pop,
    input logic            readout_go,
    input logic [     3:0] readout_collar,
    input logic [     1:0] readout_window
);

  localparam int DEPTH = 4;
  localparam int ENTRY_W = 3 + 5 + AW + NMEM;

  // Reset at the first edge
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!started) assume (!rst_n);
  end

  logic [ 18:0] diag_head;
  logic         diag_head_valid;
  logic [ 15:0] diag_map;
  logic [  2:0] diag_count;
  logic         diag_overflow;
  logic         diag_filled;
  logic [ 15:0] diag_dropped;
  logic         overflow_evt;
  logic         diag_fill_stop;
  logic         readout_busy;
  logic [ 31:0] readout_data;
  logic [ 15:0] iosel_group;
  logic [  7:0] iosel_bit;

  wm_diag #(
      .NMEM(NMEM),
      .MAXS(1),
      .AW  (AW)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .batch_start     (batch_start),
      .cfg_stop_on_fail(cfg_stop_on_fail),
      .cfg_diag_start  (cfg_diag_start),
      .lag_elem        (lag_elem),
      .lag_op          (lag_op),
      .lag_addr        (lag_addr),
      .lag_fail_map    (lag_fail_map),
      .ret_fail        (ret_fail),
      .eng_stopped     (eng_stopped),
      .diag_fill_stop  (diag_fill_stop),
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
      .iosel_group     (iosel_group),
      .iosel_bit       (iosel_bit)
  );

  // Reference queue of the entries the FIFO took
  // A failing cycle is logged when the FIFO is past its start point and not filled, so the
  // push is taken from the design and the queue checks what becomes of it.
  wire                push = u_dut.diag_push;
  wire                pop = fifo_pop && diag_head_valid;
  wire  [ENTRY_W-1:0] entry_in = {lag_op, lag_elem, lag_addr, lag_fail_map};

  logic [ENTRY_W-1:0] model_entry                                           [DEPTH];
  logic [        2:0] model_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= 3'd0;
    end else if (run_start) begin
      model_count <= 3'd0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (pop) begin
          if (slot + 1 < model_count) model_entry[slot] <= model_entry[slot+1];
          if (push && slot + 1 == model_count) model_entry[slot] <= entry_in;
        end else if (push && slot == model_count) begin
          model_entry[slot] <= entry_in;
        end
      end
      model_count <= model_count + 3'(push) - 3'(pop);
    end
  end

  // Head of the reference queue in the design's output format
  wire [ENTRY_W-1:0] model_head = model_entry[0];
  wire [       18:0] model_head_out = {model_head[ENTRY_W-1-:8], 3'b000, model_head[NMEM+:AW]};
  wire [       15:0] model_map = 16'(model_head[NMEM-1:0]);

  // Check count, pointers and contents
  wire [        1:0] ptr_span = u_dut.diag_wr_ptr_q - u_dut.diag_rd_ptr_q;

  always @(posedge clk) begin
    if (rst_n && started) begin
      assert (diag_count <= 3'(DEPTH));
      assert (ptr_span == diag_count[1:0]);
      assert (diag_count == model_count);
      assert (diag_head_valid == (diag_count != 3'd0));
      assert (!push || diag_count < 3'(DEPTH) || pop);
      if (diag_head_valid) begin
        assert (diag_head == model_head_out);
        assert (diag_map == model_map);
      end
    end
  end

  // Invariant of the stored entries that makes the contents check inductive
  wire [DEPTH*ENTRY_W-1:0] entries = u_dut.diag_entries;
  wire [              1:0] rd_ptr = u_dut.diag_rd_ptr_q;

  always @(posedge clk) begin
    if (rst_n && started) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (k < model_count) assert (entries[2'(rd_ptr+k)*ENTRY_W+:ENTRY_W] == model_entry[k]);
      end
    end
  end

  // Reach a full FIFO that drains while pushing
  always @(posedge clk) begin
    if (rst_n && started) begin
      cover (diag_count == 3'(DEPTH) && push && pop);
      cover (overflow_evt && diag_count == 3'(DEPTH));
    end
  end

endmodule
