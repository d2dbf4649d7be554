// Clock gate on the ASAP7 cell

module wm_clk_gate (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

endmodule
