// Gated register field

module wm_regmap_field #(
    parameter integer             WIDTH       = 8,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input              clk,
    input              rst_n,
    input              en,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  reg  [WIDTH-1:0] field_q;
  wire             field_gclk;

  // Open the gate during reset as well, so the field loads its reset value even where the
  // reset never sees a falling edge, as in a two-state simulation that starts at zero.
  wm_clk_gate u_gate (
      .clk    (clk),
      .en     (en | ~rst_n),
      .test_en(1'b0),
      .gclk   (field_gclk)
  );

  always @(posedge field_gclk or negedge rst_n) begin
    if (!rst_n) begin
      field_q <= RESET_VALUE;
    end else begin
      field_q <= d;
    end
  end

  assign q = field_q;

endmodule
