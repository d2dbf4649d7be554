// SECDED encoder

module wm_secded_enc (
    data,
    code
);

  `include "wm_secded.vh"

  input [SECDED_DATA_W-1:0] data;
  output [SECDED_CODE_W-1:0] code;

  // Form the check bits
  genvar k;
  generate
    for (k = 0; k < SECDED_CHECK_W; k = k + 1) begin : g_check
      localparam [SECDED_DATA_W-1:0] MASK = wm_secded_mask(k);
      assign code[SECDED_DATA_W+k] = ^(data & MASK);
    end
  endgenerate

  assign code[SECDED_DATA_W-1:0] = data;

endmodule
