// SECDED encoder

module wm_secded_enc (
    data,
    check_bits
);

  `include "wm_secded.vh"
  `include "wm_secded_terms.vh"

  input [SECDED_DATA_W-1:0] data;
  output [SECDED_CHECK_W-1:0] check_bits;

  // Split per bit, so the terms that read earlier terms form no loop in simulation
  wire [SECDED_TERMS-1:0] enc_term  /* verilator split_var */;

  // Form the decoder's parity terms with the check bits at zero, whose gates synthesis removes
  assign enc_term[SECDED_CODE_W-1:0] = {{SECDED_CHECK_W{1'b0}}, data};

  genvar g;
  generate
    for (g = 0; g < SECDED_GATES; g = g + 1) begin : g_term
      localparam [SECDED_TERM_INDEX_W-1:0] FIRST =
          SECDED_GATE_INPUTS[(2*g+1)*SECDED_TERM_INDEX_W+:SECDED_TERM_INDEX_W];
      localparam [SECDED_TERM_INDEX_W-1:0] SECOND = SECDED_GATE_INPUTS[2*g*SECDED_TERM_INDEX_W+:SECDED_TERM_INDEX_W];
      assign enc_term[SECDED_CODE_W+g] = enc_term[FIRST] ^ enc_term[SECOND];
    end
  endgenerate

  // Take the check bits from the syndrome roots
  genvar k;
  generate
    for (k = 0; k < SECDED_CHECK_W; k = k + 1) begin : g_check
      assign check_bits[k] = enc_term[SECDED_ROOTS[k*SECDED_TERM_INDEX_W+:SECDED_TERM_INDEX_W]];
    end
  endgenerate

endmodule
