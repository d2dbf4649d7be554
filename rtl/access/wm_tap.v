// JTAG TAP controller

module wm_tap #(
    parameter integer        NC     = 4,
    parameter         [31:0] IDCODE = 32'h1574D001
) (
    input           tck,
    input           trst_n,
    input           tms,
    input           tdi,
    output          tdo,
    output          tdo_en,
    output          tap_own_wir,
    output          tap_own_wdr,
    output          tap_own_xfr,
    output          tap_capture_dr,
    output          tap_shift_dr,
    output          tap_update_dr,
    output [NC-1:0] tap_segsel,
    input           chain_tdo
);

  `include "wm_opcodes.vh"

  // Controller states, encoded as in the standard's example
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_EXIT2_DR = 4'h0;
  localparam [STATE_W-1:0] ST_EXIT1_DR = 4'h1;
  localparam [STATE_W-1:0] ST_SHIFT_DR = 4'h2;
  localparam [STATE_W-1:0] ST_PAUSE_DR = 4'h3;
  localparam [STATE_W-1:0] ST_SELECT_IR = 4'h4;
  localparam [STATE_W-1:0] ST_UPDATE_DR = 4'h5;
  localparam [STATE_W-1:0] ST_CAPTURE_DR = 4'h6;
  localparam [STATE_W-1:0] ST_SELECT_DR = 4'h7;
  localparam [STATE_W-1:0] ST_EXIT2_IR = 4'h8;
  localparam [STATE_W-1:0] ST_EXIT1_IR = 4'h9;
  localparam [STATE_W-1:0] ST_SHIFT_IR = 4'hA;
  localparam [STATE_W-1:0] ST_PAUSE_IR = 4'hB;
  localparam [STATE_W-1:0] ST_IDLE = 4'hC;
  localparam [STATE_W-1:0] ST_UPDATE_IR = 4'hD;
  localparam [STATE_W-1:0] ST_CAPTURE_IR = 4'hE;
  localparam [STATE_W-1:0] ST_RESET = 4'hF;

  localparam integer SCAN_W = 32;
  // The low part holds the instruction and up to four segment select bits
  localparam integer SCAN_LOW_W = 4;
  localparam integer SCAN_HIGH_W = SCAN_W - SCAN_LOW_W;
  localparam [NC-1:0] SEGSEL_RESET = 1;

  reg     [    STATE_W-1:0] tap_state_q;
  reg     [    STATE_W-1:0] tap_state_d;
  reg     [   TAP_IR_W-1:0] tap_ir_q;
  reg     [         NC-1:0] tap_segsel_q;
  reg     [ SCAN_LOW_W-1:0] tap_low_q;
  reg     [ SCAN_LOW_W-1:0] tap_low_d;
  reg     [ SCAN_LOW_W-1:0] tap_low_shift;
  reg     [SCAN_HIGH_W-1:0] tap_high_q;
  integer                   tap_low_top;
  reg                       tap_tdo_q;
  reg                       tap_tdo_en_q;
  integer                   i;

  // Decode instruction
  wire                      tap_ir_idcode = (tap_ir_q == TAP_IR_IDCODE);
  wire                      tap_ir_segsel = (tap_ir_q == TAP_IR_SEGSEL);
  wire                      tap_ir_wir = (tap_ir_q == TAP_IR_WIR);
  wire                      tap_ir_wdr = (tap_ir_q == TAP_IR_WDR);
  wire                      tap_ir_xfr = (tap_ir_q == TAP_IR_XFR);
  wire                      tap_ir_private = tap_ir_wir | tap_ir_wdr | tap_ir_xfr;

  // Step state machine
  always @(*) begin
    case (tap_state_q)
      ST_RESET:      tap_state_d = tms ? ST_RESET : ST_IDLE;
      ST_IDLE:       tap_state_d = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_DR:  tap_state_d = tms ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: tap_state_d = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR:   tap_state_d = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR:   tap_state_d = tms ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR:   tap_state_d = tms ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR:   tap_state_d = tms ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR:  tap_state_d = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_IR:  tap_state_d = tms ? ST_RESET : ST_CAPTURE_IR;
      ST_CAPTURE_IR: tap_state_d = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR:   tap_state_d = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR:   tap_state_d = tms ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR:   tap_state_d = tms ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR:   tap_state_d = tms ? ST_UPDATE_IR : ST_SHIFT_IR;
      default:       tap_state_d = tms ? ST_SELECT_DR : ST_IDLE;
    endcase
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_state_q <= ST_RESET;
    end else begin
      tap_state_q <= tap_state_d;
    end
  end

  // Share one scan register between the IR and the TAP's own data registers.
  // The low part shifts the instruction, the segment select or the bypass bit,
  // and only IDCODE reaches the high part.
  wire tap_capture_ir_st = (tap_state_q == ST_CAPTURE_IR);
  wire tap_shift_ir_st = (tap_state_q == ST_SHIFT_IR);
  wire tap_capture_dr_st = (tap_state_q == ST_CAPTURE_DR);
  wire tap_shift_dr_st = (tap_state_q == ST_SHIFT_DR);
  wire tap_low_en = tap_capture_ir_st | tap_shift_ir_st | tap_capture_dr_st | tap_shift_dr_st;
  wire tap_high_en = tap_ir_idcode & (tap_capture_dr_st | tap_shift_dr_st);
  wire tap_low_gclk;
  wire tap_high_gclk;

  wm_clk_gate u_low_gate (
      .clk    (tck),
      .en     (tap_low_en),
      .test_en(1'b0),
      .gclk   (tap_low_gclk)
  );

  wm_clk_gate u_high_gate (
      .clk    (tck),
      .en     (tap_high_en),
      .test_en(1'b0),
      .gclk   (tap_high_gclk)
  );

  // Pick where TDI enters the low part
  always @(*) begin
    if (tap_shift_ir_st) begin
      tap_low_top = TAP_IR_W - 1;
    end else if (tap_ir_idcode) begin
      tap_low_top = SCAN_LOW_W;
    end else if (tap_ir_segsel) begin
      tap_low_top = NC - 1;
    end else begin
      tap_low_top = 0;
    end
  end

  // Capture or shift the low part
  always @(*) begin
    for (i = 0; i < SCAN_LOW_W; i = i + 1) begin
      if (i == tap_low_top) begin
        tap_low_shift[i] = tdi;
      end else if (i == SCAN_LOW_W - 1) begin
        tap_low_shift[i] = tap_high_q[0];
      end else begin
        tap_low_shift[i] = tap_low_q[i+1];
      end
    end

    if (tap_capture_ir_st) begin
      tap_low_d = TAP_IR_CAPTURE;
    end else if (tap_capture_dr_st && tap_ir_idcode) begin
      tap_low_d = IDCODE[SCAN_LOW_W-1:0];
    end else if (tap_capture_dr_st && tap_ir_segsel) begin
      tap_low_d         = {SCAN_LOW_W{1'b0}};
      tap_low_d[NC-1:0] = tap_segsel_q;
    end else if (tap_capture_dr_st) begin
      tap_low_d = {SCAN_LOW_W{1'b0}};
    end else begin
      tap_low_d = tap_low_shift;
    end
  end

  // Leave the scan register without reset, every scan captures before it shifts
  always @(posedge tap_low_gclk) begin
    tap_low_q <= tap_low_d;
  end

  // Capture or shift the IDCODE high part
  always @(posedge tap_high_gclk) begin
    if (tap_capture_dr_st) begin
      tap_high_q <= IDCODE[SCAN_W-1:SCAN_LOW_W];
    end else begin
      tap_high_q <= {tdi, tap_high_q[SCAN_HIGH_W-1:1]};
    end
  end

  // Update instruction
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_ir_q <= TAP_IR_IDCODE;
    end else if (tap_state_q == ST_RESET) begin
      tap_ir_q <= TAP_IR_IDCODE;
    end else if (tap_state_q == ST_UPDATE_IR) begin
      tap_ir_q <= tap_low_q;
    end
  end

  // Update segment select
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_segsel_q <= SEGSEL_RESET;
    end else if (tap_state_q == ST_RESET) begin
      tap_segsel_q <= SEGSEL_RESET;
    end else if (tap_state_q == ST_UPDATE_DR && tap_ir_segsel) begin
      tap_segsel_q <= tap_low_q[NC-1:0];
    end
  end

  // Drive TDO from the falling edge
  wire tap_shifting = tap_shift_ir_st | tap_shift_dr_st;
  wire tap_tdo_d = tap_shift_dr_st && tap_ir_private ? chain_tdo : tap_shifting & tap_low_q[0];

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_tdo_q <= 1'b0;
    end else begin
      tap_tdo_q <= tap_tdo_d;
    end
  end

  // Enable TDO exactly while in a shift state, from a flop to keep it glitch free
  wire tap_tdo_en_d = (tap_state_d == ST_SHIFT_IR) || (tap_state_d == ST_SHIFT_DR);

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_tdo_en_q <= 1'b0;
    end else begin
      tap_tdo_en_q <= tap_tdo_en_d;
    end
  end

  assign tdo            = tap_tdo_q;
  assign tdo_en         = tap_tdo_en_q;

  assign tap_own_wir    = tap_ir_wir;
  assign tap_own_wdr    = tap_ir_wdr;
  assign tap_own_xfr    = tap_ir_xfr;
  assign tap_capture_dr = tap_capture_dr_st;
  assign tap_shift_dr   = tap_shift_dr_st;
  assign tap_update_dr  = (tap_state_q == ST_UPDATE_DR);
  assign tap_segsel     = tap_segsel_q;

endmodule
