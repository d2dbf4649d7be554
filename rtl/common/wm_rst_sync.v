// Reset synchronizer

module wm_rst_sync (
    input  clk,
    input  arst_n,
    output srst_n
);

  reg rst_meta_q;
  reg rst_out_q;

  // Assert at once, release after two edges
  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
    end
  end

  assign srst_n = rst_out_q;

endmodule
