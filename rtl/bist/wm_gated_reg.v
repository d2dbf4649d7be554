// Register group with load enable

module wm_gated_reg #(
    parameter integer             WIDTH       = 8,
    parameter integer             HAS_RESET   = 1,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input              clk,
    input              rst_n,
    input              en,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  // Groups under eight bits keep a load multiplexer, because a clock gate costs more than the
  // multiplexers it would replace.
  localparam integer GATE_MIN_W = 8;

  reg  [WIDTH-1:0] greg_q;
  wire             greg_clk;
  wire [WIDTH-1:0] greg_d;

  generate
    if (WIDTH >= GATE_MIN_W) begin : g_gate
      // Open the gate during reset as well, so the reset value also loads on a clock edge
      // when the reset net gives the flops no edge of its own.
      wm_clk_gate u_gate (
          .clk    (clk),
          .en     (en | (HAS_RESET != 0 && !rst_n)),
          .test_en(1'b0),
          .gclk   (greg_clk)
      );

      assign greg_d = d;
    end else begin : g_mux
      assign greg_clk = clk;
      assign greg_d   = en ? d : greg_q;
    end

    if (HAS_RESET != 0) begin : g_reset
      always @(posedge greg_clk or negedge rst_n) begin
        if (!rst_n) begin
          greg_q <= RESET_VALUE;
        end else begin
          greg_q <= greg_d;
        end
      end
    end else begin : g_plain
      wire greg_unused_rst_n = rst_n;

      always @(posedge greg_clk) begin
        greg_q <= greg_d;
      end
    end
  endgenerate

  assign q = greg_q;

endmodule
