// SECDED encoder

module wm_secded_enc (
    input  [63:0] data,
    output [71:0] code
);

  localparam integer DATA_W = 64;
  localparam integer CODE_W = 72;
  localparam integer CHECK_W = 7;

  // Return the data bit held at a Hamming position that is not a power of two
  function integer data_index;
    input integer position;
    integer k;
    begin
      data_index = position - 1;
      for (k = 0; k < CHECK_W; k = k + 1) begin
        if ((1 << k) < position) data_index = data_index - 1;
      end
    end
  endfunction

  // Return the data bits covered by check bit k
  function [DATA_W-1:0] check_mask;
    input integer k;
    integer position;
    begin
      check_mask = {DATA_W{1'b0}};
      for (position = 3; position < CODE_W; position = position + 1) begin
        if ((position & (position - 1)) != 0 && ((position >> k) & 1) == 1)
          check_mask[data_index(position)] = 1'b1;
      end
    end
  endfunction

  // Return the data bits whose position has an even number of ones
  function [DATA_W-1:0] parity_mask;
    input integer unused;
    integer position;
    integer k;
    integer weight;
    begin
      parity_mask = {DATA_W{1'b0}};
      for (position = 3; position < CODE_W; position = position + 1) begin
        weight = 0;
        for (k = 0; k < CHECK_W; k = k + 1) weight = weight + ((position >> k) & 1);
        if ((position & (position - 1)) != 0 && (weight & 1) == 0)
          parity_mask[data_index(position)] = 1'b1;
      end
    end
  endfunction

  localparam [DATA_W-1:0] PARITY_MASK = parity_mask(0);

  wire [CHECK_W-1:0] enc_check;
  wire               enc_parity;

  // Form the check bits
  genvar n;
  generate
    for (n = 0; n < CHECK_W; n = n + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(n);
      assign enc_check[n] = ^(data & MASK);
    end
  endgenerate

  // Take the overall parity straight from the data. A data bit at a position of odd weight
  // already reaches the parity through an odd number of check bits, so only the even-weight
  // positions remain, which halves the tree.
  assign enc_parity = ^(data & PARITY_MASK);

  // Place data, check and parity bits
  genvar p;
  generate
    for (p = 0; p < CODE_W; p = p + 1) begin : g_place
      if (p == 0) begin : g_parity
        assign code[p] = enc_parity;
      end else if ((p & (p - 1)) == 0) begin : g_check_bit
        assign code[p] = enc_check[$clog2(p)];
      end else begin : g_data_bit
        assign code[p] = data[data_index(p)];
      end
    end
  endgenerate

endmodule
