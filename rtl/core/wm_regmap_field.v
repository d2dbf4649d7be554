// Gated register field

module wm_regmap_field #(
    parameter integer WIDTH = 8
) (
    input              clk,
    input              rst_n,
    input              en,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  reg  [WIDTH-1:0] field_q;
  wire             field_gclk;

  // Open the gate during reset, when d carries the reset value
  // The field has no reset of its own: it takes its reset value from clk edges while rst_n is
  // low, so clk must run during reset. The reset synchronizer's release gives at least two.
  wm_clk_gate u_gate (
      .clk    (clk),
      .en     (en | ~rst_n),
      .test_en(1'b0),
      .gclk   (field_gclk)
  );

  always @(posedge field_gclk) begin
    field_q <= d;
  end

  assign q = field_q;

endmodule
