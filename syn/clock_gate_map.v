// Clock gate to ASAP7 cell

module wm_clk_gate (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

  ICGx1_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

endmodule
