// JTAG tasks
//
//   jtag_step(tms_value, tdi_value, tdo_value)
//   jtag_reset_tms()
//   jtag_idle(cycles)
//   jtag_ir(instruction, captured)
//   jtag_dr(length, data_in, data_out)
//   jtag_dr_noshift()
//   tap_segsel(mask, captured)
//   tap_wir(mask, wir_per_cluster, captured_per_cluster)
//   tap_regacc_select(cluster)
//
// Every task starts and ends in Run-Test/Idle except jtag_reset_tms, which may
// start anywhere. Data vectors are shifted LSB first. The DR tasks record the
// rising edge that leaves Update-DR with mark_update().
//
// The scans run in one server process and the tasks only post requests to it.
// The simulator inlines every task call, and nested calls from many tests
// would otherwise multiply the generated code.

localparam integer JTAG_MAX = 1024;
localparam integer JTAG_OP_DR = 0;
localparam integer JTAG_OP_IR = 1;
localparam integer JTAG_OP_NOSHIFT = 2;
localparam integer JTAG_OP_RESET = 3;
localparam integer JTAG_OP_IDLE = 4;

integer jtag_requests = 0;
integer jtag_served = 0;
bit jtag_busy = 1'b0;
integer jtag_op;
integer jtag_length;
logic [JTAG_MAX-1:0] jtag_in;
logic [JTAG_MAX-1:0] jtag_out;

// Drive TMS and TDI after the falling edge, sample TDO before the rising edge
task automatic jtag_step(input bit tms_value, input bit tdi_value, output bit tdo_value);
  @(negedge tck);
  tms = tms_value;
  tdi = tdi_value;
  #(TCK_HALF / 2);
  tdo_value = tdo;
  @(posedge tck);
endtask

task automatic jtag_call(input integer op, input integer length, input [JTAG_MAX-1:0] data_in,
                         output [JTAG_MAX-1:0] data_out);
  wait (!jtag_busy);
  jtag_busy = 1'b1;
  jtag_op = op;
  jtag_length = length;
  jtag_in = data_in;
  jtag_requests = jtag_requests + 1;
  wait (jtag_served == jtag_requests);
  data_out = jtag_out;
  jtag_busy = 1'b0;
endtask

initial begin : jtag_server
  bit unused;
  integer i;
  forever begin
    wait (jtag_requests != jtag_served);
    jtag_out = '0;
    case (jtag_op)
      JTAG_OP_DR: begin
        jtag_step(1'b1, 1'b0, unused);
        jtag_step(1'b0, 1'b0, unused);
        jtag_step(1'b0, 1'b0, unused);
        for (i = 0; i < jtag_length; i = i + 1) jtag_step(i == jtag_length - 1, jtag_in[i], jtag_out[i]);
        jtag_step(1'b1, 1'b0, unused);
        jtag_step(1'b0, 1'b0, unused);
        mark_update();
      end
      JTAG_OP_IR: begin
        jtag_step(1'b1, 1'b0, unused);
        jtag_step(1'b1, 1'b0, unused);
        jtag_step(1'b0, 1'b0, unused);
        jtag_step(1'b0, 1'b0, unused);
        for (i = 0; i < TAP_IR_W; i = i + 1) jtag_step(i == TAP_IR_W - 1, jtag_in[i], jtag_out[i]);
        jtag_step(1'b1, 1'b0, unused);
        jtag_step(1'b0, 1'b0, unused);
      end
      JTAG_OP_NOSHIFT: begin
        jtag_step(1'b1, 1'b0, unused);
        jtag_step(1'b0, 1'b0, unused);
        jtag_step(1'b1, 1'b0, unused);
        jtag_step(1'b1, 1'b0, unused);
        jtag_step(1'b0, 1'b0, unused);
        mark_update();
      end
      JTAG_OP_RESET: begin
        repeat (5) jtag_step(1'b1, 1'b0, unused);
        jtag_step(1'b0, 1'b0, unused);
      end
      default: repeat (jtag_length) jtag_step(1'b0, 1'b0, unused);
    endcase
    jtag_served = jtag_requests;
  end
end

task automatic jtag_reset_tms();
  logic [JTAG_MAX-1:0] unused;
  jtag_call(JTAG_OP_RESET, 0, '0, unused);
endtask

task automatic jtag_idle(input integer cycles);
  logic [JTAG_MAX-1:0] unused;
  jtag_call(JTAG_OP_IDLE, cycles, '0, unused);
endtask

task automatic jtag_ir(input [TAP_IR_W-1:0] instruction, output [TAP_IR_W-1:0] captured);
  logic [JTAG_MAX-1:0] out;
  jtag_call(JTAG_OP_IR, TAP_IR_W, {{(JTAG_MAX - TAP_IR_W) {1'b0}}, instruction}, out);
  captured = out[TAP_IR_W-1:0];
endtask

task automatic jtag_dr(input integer length, input [JTAG_MAX-1:0] data_in, output [JTAG_MAX-1:0] data_out);
  jtag_call(JTAG_OP_DR, length, data_in, data_out);
endtask

// Capture-DR, Exit1-DR, Update-DR without a shift
task automatic jtag_dr_noshift();
  logic [JTAG_MAX-1:0] unused;
  jtag_call(JTAG_OP_NOSHIFT, 0, '0, unused);
endtask

task automatic tap_segsel(input [MAX_CLUSTERS-1:0] mask, output [MAX_CLUSTERS-1:0] captured);
  logic [TAP_IR_W-1:0] ir;
  logic [JTAG_MAX-1:0] out;
  jtag_ir(TAP_IR_SEGSEL, ir);
  jtag_dr(NC, {{(JTAG_MAX - MAX_CLUSTERS) {1'b0}}, mask}, out);
  captured = out[MAX_CLUSTERS-1:0];
endtask

// Write the WIRs of the selected clusters under WM_WIR, 3 bits per cluster
task automatic tap_wir(input [MAX_CLUSTERS-1:0] mask, input [MAX_CLUSTERS*WIR_W-1:0] wir,
                       output [MAX_CLUSTERS*WIR_W-1:0] captured);
  logic [TAP_IR_W-1:0] ir;
  logic [JTAG_MAX-1:0] din;
  logic [JTAG_MAX-1:0] dout;
  integer c;
  integer n;
  din = '0;
  n = 0;
  for (c = 0; c < NC; c = c + 1)
    if (mask[c]) begin
      din[n+:WIR_W] = wir[c*WIR_W+:WIR_W];
      n = n + WIR_W;
    end
  jtag_ir(TAP_IR_WIR, ir);
  jtag_dr(n == 0 ? 1 : n, din, dout);
  captured = '0;
  n = 0;
  for (c = 0; c < NC; c = c + 1)
    if (mask[c]) begin
      captured[c*WIR_W+:WIR_W] = dout[n+:WIR_W];
      n = n + WIR_W;
    end
endtask

// Select one cluster, put its wrapper in WM_REGACC and leave IR at WM_WDR
task automatic tap_regacc_select(input integer c);
  logic [MAX_CLUSTERS-1:0] segsel;
  logic [MAX_CLUSTERS*WIR_W-1:0] wir;
  logic [TAP_IR_W-1:0] ir;
  tap_segsel(1 << c, segsel);
  wir = '0;
  wir[c*WIR_W+:WIR_W] = WIR_REGACC;
  tap_wir(1 << c, wir, wir);
  jtag_ir(TAP_IR_WDR, ir);
endtask
