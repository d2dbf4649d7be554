// SECDED code columns

// Function arguments are used in part, so unused bits here are expected.
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL

localparam integer SECDED_DATA_W = 64;
localparam integer SECDED_CHECK_W = 8;
localparam integer SECDED_CODE_W = SECDED_DATA_W + SECDED_CHECK_W;
localparam integer SECDED_WEIGHT3_COLS = 56;
localparam [SECDED_CHECK_W-1:0] SECDED_WEIGHT5_BASE = 8'h1F;
localparam integer SECDED_SYNDROMES = 1 << SECDED_CHECK_W;

// Return every data bit's column: weight-3 bytes in ascending order, then 8'h1F rotated.
// Bit j's column is in bits [8*j+7:8*j]. The table is built in one pass, because
// elaboration tools evaluate constant functions slowly.
function [SECDED_DATA_W*SECDED_CHECK_W-1:0] wm_secded_columns;
  input integer unused;
  integer value;
  integer found;
  integer weight;
  integer bit_index;
  integer rotation;
  begin
    wm_secded_columns = {(SECDED_DATA_W * SECDED_CHECK_W) {1'b0}};
    found             = 0;
    for (value = 0; value < SECDED_SYNDROMES; value = value + 1) begin
      weight = 0;
      for (bit_index = 0; bit_index < SECDED_CHECK_W; bit_index = bit_index + 1) begin
        weight = weight + ((value >> bit_index) & 1);
      end
      if (weight == 3) begin
        wm_secded_columns[found*SECDED_CHECK_W+:SECDED_CHECK_W] = value[SECDED_CHECK_W-1:0];
        found                                                   = found + 1;
      end
    end
    for (
        rotation = 0; rotation < SECDED_DATA_W - SECDED_WEIGHT3_COLS; rotation = rotation + 1
    ) begin
      wm_secded_columns[(SECDED_WEIGHT3_COLS+rotation)*SECDED_CHECK_W+:SECDED_CHECK_W] =
          (SECDED_WEIGHT5_BASE << rotation) | (SECDED_WEIGHT5_BASE >> (SECDED_CHECK_W - rotation));
    end
  end
endfunction

// Return the syndromes of a correctable error: a data bit's column or a weight-one value
function [SECDED_SYNDROMES-1:0] wm_secded_single_table;
  input [SECDED_DATA_W*SECDED_CHECK_W-1:0] columns;
  integer index;
  integer bit_index;
  begin
    wm_secded_single_table = {SECDED_SYNDROMES{1'b0}};
    for (index = 0; index < SECDED_DATA_W; index = index + 1) begin
      wm_secded_single_table[columns[index*SECDED_CHECK_W+:SECDED_CHECK_W]] = 1'b1;
    end
    for (bit_index = 0; bit_index < SECDED_CHECK_W; bit_index = bit_index + 1) begin
      wm_secded_single_table[1<<bit_index] = 1'b1;
    end
  end
endfunction

localparam [SECDED_DATA_W*SECDED_CHECK_W-1:0] SECDED_COLUMNS = wm_secded_columns(0);

// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNUSEDPARAM
