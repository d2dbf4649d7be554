// Latch-based clock gate

module wm_clk_gate (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

  reg gate_en_l;

  // Latch the enable while the clock is low
  always @(*) begin
    if (!clk) gate_en_l = en | test_en;
  end

  assign gclk = clk & gate_en_l;

endmodule
