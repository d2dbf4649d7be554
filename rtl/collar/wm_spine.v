// Cluster spine

module wm_spine #(
    parameter integer        NMEM    = 1,
    parameter integer        AW      = 11,
    parameter         [31:0] STAGES  = 32'h0,
    parameter integer        INFIELD = 0
) (
    input                    clk,
    input                    rst_n,
    input  [            1:0] sp_op,
    input  [         AW-1:0] sp_addr,
    input                    sp_x,
    input                    sp_y,
    output [NMEM*(4+AW)-1:0] tap_word,
    output [NMEM*(2+AW)-1:0] held_word,
    input  [       NMEM-1:0] col_fail,
    output [       NMEM-1:0] ret_fail,
    input  [       NMEM-1:0] col_bit0,
    output [       NMEM-1:0] ret_bit0
);

  `include "wm_opcodes.vh"

  localparam integer WORD_W = OP_W + AW + 2;
  localparam integer DATA_W = AW + 2;
  localparam integer STAGE_FIELD_W = 2;

  // Return the stage count of memory m
  function integer stage_count;
    input integer index;
    begin
      stage_count = ((STAGES >> (STAGE_FIELD_W * index)) & 3) + 1;
    end
  endfunction

  // Return the largest stage count of the cluster
  function integer max_stage_count;
    input integer unused;
    integer index;
    begin
      max_stage_count = 1;
      for (index = 0; index < NMEM; index = index + 1) begin
        if (stage_count(index) > max_stage_count) max_stage_count = stage_count(index);
      end
    end
  endfunction

  localparam integer LAST_STAGE = max_stage_count(0);

  // Stage words and held data, stage 0 being the controller's issue register
  // A stage registers the op and the command field of every word, but the address and class
  // values only of reads and writes. Its held data is the collar input register of its depth
  // and also feeds the next stage, so commands never reach the held address that a clamp and
  // the readout rely on.
  localparam integer FIELD_LSB = 2;
  localparam integer FIELD_W = CMD_LSB + CMD_W;

  wire [      LAST_STAGE*OP_W-1:0] sp_op_stage;
  wire [   LAST_STAGE*FIELD_W-1:0] sp_field_stage;
  wire [(LAST_STAGE+1)*DATA_W-1:0] sp_held;

  assign sp_op_stage[0+:OP_W]       = sp_op;
  assign sp_field_stage[0+:FIELD_W] = sp_addr[FIELD_W-1:0];
  assign sp_held[0+:DATA_W]         = {sp_addr, sp_x, sp_y};

  genvar k;
  generate
    if (LAST_STAGE == 1) begin : g_no_stage
      wire stage_unused = rst_n;
    end

    for (k = 1; k < LAST_STAGE; k = k + 1) begin : g_stage
      reg [   OP_W-1:0] sp_op_q;
      reg [FIELD_W-1:0] sp_field_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sp_op_q <= OP_IDLE;
        end else begin
          sp_op_q <= sp_op_stage[(k-1)*OP_W+:OP_W];
        end
      end

      always @(posedge clk) begin
        sp_field_q <= sp_field_stage[(k-1)*FIELD_W+:FIELD_W];
      end

      assign sp_op_stage[k*OP_W+:OP_W]          = sp_op_q;
      assign sp_field_stage[k*FIELD_W+:FIELD_W] = sp_field_q;
    end

    // Hold the address and class values of the last read or write at each stage
    for (k = 1; k <= LAST_STAGE; k = k + 1) begin : g_held
      wire [  OP_W-1:0] held_op = sp_op_stage[(k-1)*OP_W+:OP_W];
      wire              held_clk;
      reg  [DATA_W-1:0] sp_held_q;

      wm_clk_gate u_held_gate (
          .clk    (clk),
          .en     ((held_op == OP_READ) || (held_op == OP_WRITE)),
          .test_en(1'b0),
          .gclk   (held_clk)
      );

      always @(posedge held_clk) begin
        sp_held_q <= sp_held[(k-1)*DATA_W+:DATA_W];
      end

      assign sp_held[k*DATA_W+:DATA_W] = sp_held_q;
    end
  endgenerate

  // Form each stage's tap word from its op, command field and held data. Collars decode only
  // the op and the command field of a tap word.
  wire [LAST_STAGE*WORD_W-1:0] sp_stage;

  genvar t;
  generate
    for (t = 0; t < LAST_STAGE; t = t + 1) begin : g_tap
      assign sp_stage[t*WORD_W+:WORD_W] = {
        sp_op_stage[t*OP_W+:OP_W],
        sp_held[t*DATA_W+FIELD_LSB+FIELD_W+:DATA_W-FIELD_LSB-FIELD_W],
        sp_field_stage[t*FIELD_W+:FIELD_W],
        sp_held[t*DATA_W+:FIELD_LSB]
      };
    end
  endgenerate

  // Tap each collar at its depth and equalize its return
  genvar m;
  generate
    for (m = 0; m < NMEM; m = m + 1) begin : g_collar
      localparam integer DEPTH = LAST_STAGE - stage_count(m) + 1;
      reg  [DEPTH-1:0] sp_ret_q;
      wire [DEPTH-1:0] sp_ret_d;

      assign tap_word[m*WORD_W+:WORD_W]  = sp_stage[(stage_count(m)-1)*WORD_W+:WORD_W];
      assign held_word[m*DATA_W+:DATA_W] = sp_held[stage_count(m)*DATA_W+:DATA_W];

      if (DEPTH == 1) begin : g_return_only
        assign sp_ret_d = col_fail[m];
      end else begin : g_delay
        assign sp_ret_d = {sp_ret_q[DEPTH-2:0], col_fail[m]};
      end

      // Leave the return line without reset, the controller samples it only for its own reads
      always @(posedge clk) begin
        sp_ret_q <= sp_ret_d;
      end

      assign ret_fail[m] = sp_ret_q[DEPTH-1];

      // Return the second line of a transparent read with the same delay
      if (INFIELD != 0) begin : g_bit0
        reg  [DEPTH-1:0] sp_bit0_q;
        wire [DEPTH-1:0] sp_bit0_d;

        if (DEPTH == 1) begin : g_bit0_only
          assign sp_bit0_d = col_bit0[m];
        end else begin : g_bit0_delay
          assign sp_bit0_d = {sp_bit0_q[DEPTH-2:0], col_bit0[m]};
        end

        always @(posedge clk) begin
          sp_bit0_q <= sp_bit0_d;
        end

        assign ret_bit0[m] = sp_bit0_q[DEPTH-1];
      end else begin : g_no_bit0
        wire bit0_unused = col_bit0[m];

        assign ret_bit0[m] = 1'b0;
      end
    end
  endgenerate

endmodule
