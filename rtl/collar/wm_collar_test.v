// Collar test path

module wm_collar_test #(
    parameter integer          AW         = 11,
    parameter integer          DW         = 72,
    parameter         [DW-1:0] CLASS_MASK = {DW{1'b0}},
    parameter integer          INFIELD    = 0
) (
    input           clk,
    input           rst_n,
    input  [AW+3:0] sp_word,
    input  [AW+1:0] sp_held,
    input  [   3:0] col_index,
    input  [DW-1:0] iosel,
    input  [DW-1:0] iosel_n,
    input           held,
    input           read_port_other,
    input  [DW-1:0] m_dout,
    input           dout_parity,
    output          col_en,
    output          test_rd,
    output          test_wr,
    output [AW-1:0] test_addr,
    output [DW-1:0] test_data,
    output          col_fail,
    output          col_bit0
);

  `include "wm_opcodes.vh"

  localparam integer WORD_Y = 0;
  localparam integer WORD_X = 1;
  localparam integer WORD_ADDR_LSB = 2;
  localparam integer WORD_OP_LSB = AW + 2;
  localparam integer FIELD_W = CMD_LSB + CMD_W;

  // Spine word fields
  wire [      OP_W-1:0] sp_op;
  wire [   FIELD_W-1:0] sp_field;
  wire [AW-FIELD_W+1:0] sp_data_unused;
  wire                  sp_cmd_enable;
  wire                  sp_cmd_release;
  wire                  sp_cmd_transparent;

  // Stage S registers, the address and class values shared in the spine
  reg                   col_en_q;
  reg                   col_rd_q;
  reg                   col_wr_q;
  wire [        AW-1:0] col_addr_q;
  wire                  col_x_q;
  wire                  col_y_q;
  wire                  col_en_d;
  wire [        DW-1:0] col_class_data;

  // Expected word and compare
  reg                   col_exp_x_q;
  reg                   col_exp_y_q;
  reg                   col_rdflag_q;
  reg                   col_fail_q;
  wire                  col_fail_d;
  wire                  col_ones_x;
  wire                  col_zeros_x;
  wire                  col_ones_y;
  wire                  col_zeros_y;
  wire                  col_mismatch;

  // Decode commands from the tap word
  assign sp_op = sp_word[WORD_OP_LSB+:OP_W];
  assign sp_field = sp_word[WORD_ADDR_LSB+:FIELD_W];
  assign sp_data_unused = {sp_word[WORD_OP_LSB-1:WORD_ADDR_LSB+FIELD_W], sp_word[WORD_X:WORD_Y]};
  assign sp_cmd_enable = (sp_op == OP_CMD) && (sp_field[CMD_LSB+:CMD_W] == CMD_ENABLE) &&
      (sp_field[CMD_IDX_W-1:0] == col_index);
  assign sp_cmd_release = (sp_op == OP_CMD) && (sp_field[CMD_LSB+:CMD_W] == CMD_RELEASE_ALL);
  assign col_en_d = sp_cmd_enable || sp_cmd_transparent || (col_en_q && !sp_cmd_release);

  // Register batch enable and op flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_en_q <= 1'b0;
      col_rd_q <= 1'b0;
      col_wr_q <= 1'b0;
    end else begin
      col_en_q <= col_en_d;
      col_rd_q <= col_en_q && (sp_op == OP_READ);
      col_wr_q <= col_en_q && (sp_op == OP_WRITE);
    end
  end

  // Take the held address and class values of the last read or write. They stay through idle
  // and command ops, which a clamp and the readout rely on.
  assign col_addr_q     = sp_held[WORD_ADDR_LSB+:AW];
  assign col_x_q        = sp_held[WORD_X];
  assign col_y_q        = sp_held[WORD_Y];

  // Gate ops while the wrapper holds the port
  assign col_en         = col_en_q;
  assign test_rd        = col_rd_q && !held;
  assign test_wr        = col_wr_q && !held;
  assign test_addr      = col_addr_q;
  assign col_class_data = ({DW{col_y_q}} & CLASS_MASK) | ({DW{col_x_q}} & ~CLASS_MASK);

  // Hold expected class values of the last read
  always @(posedge clk) begin
    if (test_rd) begin
      col_exp_x_q <= col_x_q;
      col_exp_y_q <= col_y_q;
    end
  end

  // Track whether the macro output still holds the last read. Any other enable of the read
  // port replaces it, and leaving the batch ends it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_rdflag_q <= 1'b0;
    end else begin
      col_rdflag_q <= col_en_q && (test_rd || (col_rdflag_q && !read_port_other));
    end
  end

  // Compare the held read data
  // Every I/O of a class expects the same value, so each class looks for a selected one and a
  // selected zero, and the expected value picks between them. This takes an AND-OR term per
  // I/O instead of an XOR. The zero search uses the inverted select, which the cluster forms
  // once for all its collars.
  assign col_ones_x = |(m_dout & iosel & ~CLASS_MASK);
  assign col_zeros_x = ~&(m_dout | iosel_n | CLASS_MASK);
  assign col_ones_y = |(m_dout & iosel & CLASS_MASK);
  assign col_zeros_y = ~&(m_dout | iosel_n | ~CLASS_MASK);
  assign col_mismatch = (col_exp_x_q ? col_zeros_x : col_ones_x) |
      (col_exp_y_q ? col_zeros_y : col_ones_y);

  // Transparent mode
  // A transparent write stores the complement of the macro's read data, which still holds the
  // word of the read one cycle before. A transparent read returns the parity of the raw word
  // on the fail line and its bit 0 on the second line, in place of the compare.
  generate
    if (INFIELD != 0) begin : g_transparent
      reg col_transparent_q;
      reg col_bit0_q;

      assign sp_cmd_transparent = (sp_op == OP_CMD) &&
          (sp_field[CMD_LSB+:CMD_W] == CMD_TRANSPARENT) && (sp_field[CMD_IDX_W-1:0] == col_index);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          col_transparent_q <= 1'b0;
        end else begin
          col_transparent_q <= sp_cmd_transparent || (col_transparent_q && !sp_cmd_release);
        end
      end

      assign test_data  = col_transparent_q ? ~m_dout : col_class_data;
      assign col_fail_d = col_rdflag_q && (col_transparent_q ? dout_parity : col_mismatch);

      // Leave the bit without reset, the controller samples it only for its own reads
      always @(posedge clk) begin
        col_bit0_q <= col_rdflag_q && col_transparent_q && m_dout[0];
      end

      assign col_bit0 = col_bit0_q;
    end else begin : g_no_transparent
      wire parity_unused = dout_parity;

      assign sp_cmd_transparent = 1'b0;
      assign test_data          = col_class_data;
      assign col_fail_d         = col_rdflag_q && col_mismatch;
      assign col_bit0           = 1'b0;
    end
  endgenerate

  // Leave the fail bit without reset, the controller samples it only for its own reads
  always @(posedge clk) begin
    col_fail_q <= col_fail_d;
  end

  assign col_fail = col_fail_q;

endmodule
