// SECDED decoder

module wm_secded_dec (
    code,
    data,
    sec,
    ded,
    syndrome
);

  `include "wm_secded.vh"
  `include "wm_secded_terms.vh"

  input [SECDED_CODE_W-1:0] code;
  output [SECDED_DATA_W-1:0] data;
  output sec;
  output ded;
  output [SECDED_CHECK_W-1:0] syndrome;

  localparam integer NIBBLE_W = 4;
  localparam integer NIBBLE_VALUES = 1 << NIBBLE_W;
  localparam [SECDED_SYNDROMES-1:0] SINGLE = wm_secded_single_table(SECDED_COLUMNS);

  wire [SECDED_CHECK_W-1:0] dec_syndrome;
  wire [ NIBBLE_VALUES-1:0] dec_low;
  wire [ NIBBLE_VALUES-1:0] dec_high;
  wire [ SECDED_DATA_W-1:0] dec_data_hit;

  // Form the parity terms, split per bit so the terms that read earlier terms form no loop
  // in simulation
  wire [  SECDED_TERMS-1:0] dec_term  /* verilator split_var */;

  assign dec_term[SECDED_CODE_W-1:0] = code;

  genvar g;
  generate
    for (g = 0; g < SECDED_GATES; g = g + 1) begin : g_term
      localparam [SECDED_TERM_INDEX_W-1:0] FIRST =
          SECDED_GATE_INPUTS[(2*g+1)*SECDED_TERM_INDEX_W+:SECDED_TERM_INDEX_W];
      localparam [SECDED_TERM_INDEX_W-1:0] SECOND = SECDED_GATE_INPUTS[2*g*SECDED_TERM_INDEX_W+:SECDED_TERM_INDEX_W];
      assign dec_term[SECDED_CODE_W+g] = dec_term[FIRST] ^ dec_term[SECOND];
    end
  endgenerate

  // Take the syndrome from the roots
  genvar k;
  generate
    for (k = 0; k < SECDED_CHECK_W; k = k + 1) begin : g_syndrome
      assign dec_syndrome[k] = dec_term[SECDED_ROOTS[k*SECDED_TERM_INDEX_W+:SECDED_TERM_INDEX_W]];
    end
  endgenerate

  // Predecode both syndrome nibbles
  genvar i;
  generate
    for (i = 0; i < NIBBLE_VALUES; i = i + 1) begin : g_nibble
      assign dec_low[i]  = dec_syndrome[NIBBLE_W-1:0] == i;
      assign dec_high[i] = dec_syndrome[SECDED_CHECK_W-1:NIBBLE_W] == i;
    end
  endgenerate

  // Correct the data bit whose column matches the syndrome
  genvar j;
  generate
    for (j = 0; j < SECDED_DATA_W; j = j + 1) begin : g_correct
      localparam [SECDED_CHECK_W-1:0] COLUMN = SECDED_COLUMNS[j*SECDED_CHECK_W+:SECDED_CHECK_W];
      assign dec_data_hit[j] = dec_low[COLUMN[NIBBLE_W-1:0]] &
          dec_high[COLUMN[SECDED_CHECK_W-1:NIBBLE_W]];
      assign data[j] = code[j] ^ dec_data_hit[j];
    end
  endgenerate

  // Classify the error from the syndrome alone. The correctable syndromes form a constant
  // table of eight inputs, so the flags do not wait for the 72 data-bit matches.
  assign sec      = SINGLE[dec_syndrome];
  assign ded      = (|dec_syndrome) & ~sec;
  assign syndrome = dec_syndrome;

endmodule
