// Latch word with load enable

module wm_latch_reg #(
    parameter integer WIDTH = 8
) (
    input              clk,
    input              en,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  reg  [WIDTH-1:0] lat_q;
  wire             lat_gclk;

  wm_clk_gate u_gate (
      .clk    (clk),
      .en     (en),
      .test_en(1'b0),
      .gclk   (lat_gclk)
  );

  // Open the latches for the high phase after an enabled edge. The caller must hold d
  // stable through that phase, normally from a flop that loads on the same edge.
  always @(*) begin
    if (lat_gclk) lat_q = d;
  end

  assign q = lat_q;

endmodule
