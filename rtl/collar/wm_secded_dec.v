// SECDED decoder

module wm_secded_dec (
    input  [71:0] code,
    output [63:0] data,
    output        sec,
    output        ded
);

  localparam integer CODE_W = 72;
  localparam integer CHECK_W = 7;
  localparam integer LOW_W = 3;
  localparam integer HIGH_W = CHECK_W - LOW_W;
  localparam [CHECK_W-1:0] LAST_POSITION = 7'd71;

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

  // Return the positions whose index has bit k set
  function [CODE_W-1:0] syndrome_mask;
    input integer k;
    integer position;
    begin
      syndrome_mask = {CODE_W{1'b0}};
      for (position = 1; position < CODE_W; position = position + 1) begin
        if (((position >> k) & 1) == 1) syndrome_mask[position] = 1'b1;
      end
    end
  endfunction

  // Return the positions from 1 upwards whose index has an even number of ones
  function [CODE_W-1:0] even_mask;
    input integer unused;
    integer position;
    integer k;
    integer weight;
    begin
      even_mask = {CODE_W{1'b0}};
      for (position = 1; position < CODE_W; position = position + 1) begin
        weight = 0;
        for (k = 0; k < CHECK_W; k = k + 1) weight = weight + ((position >> k) & 1);
        if ((weight & 1) == 0) even_mask[position] = 1'b1;
      end
    end
  endfunction

  localparam [CODE_W-1:0] EVEN_MASK = even_mask(0);

  wire [    CHECK_W-1:0] dec_syndrome;
  wire                   dec_parity;
  wire [ (1<<LOW_W)-1:0] dec_low;
  wire [(1<<HIGH_W)-1:0] dec_high;
  wire                   dec_outside;

  // Form the syndrome
  genvar n;
  generate
    for (n = 0; n < CHECK_W; n = n + 1) begin : g_syndrome
      localparam [CODE_W-1:0] MASK = syndrome_mask(n);
      assign dec_syndrome[n] = ^(code & MASK);
    end
  endgenerate

  // Reuse the syndrome for the overall parity. Every odd-weight position is counted once by
  // the syndrome bits together, so only bit 0 and the even-weight positions are added.
  assign dec_parity = code[0] ^ (^dec_syndrome) ^ (^(code & EVEN_MASK));

  // Predecode the error position
  genvar i;
  generate
    for (i = 0; i < (1 << LOW_W); i = i + 1) begin : g_low
      assign dec_low[i] = dec_syndrome[LOW_W-1:0] == i;
    end
    for (i = 0; i < (1 << HIGH_W); i = i + 1) begin : g_high
      assign dec_high[i] = dec_parity && dec_syndrome[CHECK_W-1:LOW_W] == i;
    end
  endgenerate

  // Correct a single error in the data
  genvar p;
  generate
    for (p = 3; p < CODE_W; p = p + 1) begin : g_correct
      if ((p & (p - 1)) != 0) begin : g_data_bit
        assign data[data_index(p)] = code[p] ^ (dec_low[p%(1<<LOW_W)] & dec_high[p>>LOW_W]);
      end
    end
  endgenerate

  // Classify the error
  assign dec_outside = dec_syndrome > LAST_POSITION;
  assign sec         = dec_parity & ~dec_outside;
  assign ded         = dec_parity ? dec_outside : |dec_syndrome;

endmodule
