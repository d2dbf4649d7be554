// In-field test codes and constants

// Every module includes the whole set and uses a few of its constants and
// function arguments, so unused names here are expected.
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL

// Outcomes in IFT_STATUS.OUTCOME
localparam integer IFT_OUT_W = 3;
localparam [IFT_OUT_W-1:0] IFT_OUT_NONE = 3'd0;
localparam [IFT_OUT_W-1:0] IFT_OUT_PASS = 3'd1;
localparam [IFT_OUT_W-1:0] IFT_OUT_FAIL = 3'd2;
localparam [IFT_OUT_W-1:0] IFT_OUT_NOT_GRANTED = 3'd3;
localparam [IFT_OUT_W-1:0] IFT_OUT_PREEMPTED = 3'd4;
localparam [IFT_OUT_W-1:0] IFT_OUT_ABORTED = 3'd5;
localparam [IFT_OUT_W-1:0] IFT_OUT_LOST = 3'd6;
localparam [IFT_OUT_W-1:0] IFT_OUT_NOT_RUN = 3'd7;

// Period timer, PERIOD counts units of 2^14 cycles
localparam integer IFT_PRESCALE_W = 14;

// Signature registers, the ROM MISR's polynomial x^32 + x^22 + x^2 + x + 1
localparam integer IFT_SIG_W = 32;
localparam [IFT_SIG_W-1:0] IFT_SIG_POLY = 32'h0040_0007;

// Transparent March C-, elements 0 to 4 predict and 5 to 9 test
localparam integer TMC_ELEMS = 10;
localparam integer TMC_FIRST_TEST = 5;
localparam [19:0] TMC_UP_R = 20'h0_4000;
localparam [19:0] TMC_DOWN_R = 20'h2_4000;
localparam [19:0] TMC_UP_RW = 20'h0_800C;
localparam [19:0] TMC_DOWN_RW = 20'h2_800C;
localparam [19:0] TMC_UP_R_LAST = 20'h4_4000;
localparam [TMC_ELEMS*20-1:0] TMC_PROGRAM = {
  TMC_UP_R_LAST,
  TMC_DOWN_RW,
  TMC_DOWN_RW,
  TMC_UP_RW,
  TMC_UP_RW,
  TMC_UP_R,
  TMC_DOWN_R,
  TMC_DOWN_R,
  TMC_UP_R,
  TMC_UP_R
};

// Prediction elements whose bit 0 is inverted, as their test pass partners read ~word
localparam [TMC_ELEMS-1:0] TMC_PREDICT_INVERT = 10'b00_0000_1010;

// Sequencer and controller interface, per controller, at the wm_ctrl ports and with the
// same names at the wm_cluster ports. Every output is 0 outside an in-field batch.
//
// Sequencer to controller:
//   ift_launch      One-cycle pulse that starts an in-field batch of one memory.
//                   Comes only while the controller is idle and no run is active,
//                   also while the cluster is held.
//   ift_mem         Collar index of that memory in the cluster [CMD_IDX_W-1:0],
//                   stable from ift_launch to ift_end.
//   ift_stop        Level from a flop, preemption or abort. Can rise in any cycle
//                   after ift_launch and stays high until ift_end. An R32
//                   controller, or an SRAM controller in setup, elements 0 to 4 or
//                   element 9, issues no read or write from the cycle in which it
//                   sees it. In elements 5 to 8 it finishes element 6 or 8,
//                   whichever ends first, and then stops.
//
// Controller to sequencer:
//   ift_ret_valid   One cycle per returning read slot of the batch, SRAM only.
//                   Every slot is delivered before ift_end.
//   ift_ret_elem    Element of that read, 0 to 9 [ELEM_IDX_W-1:0].
//   ift_ret_parity  Fail line of the memory under test in that slot.
//   ift_ret_bit0    Second return line of that memory in that slot.
//   ift_dirty       Level, high from the cycle in which the first WRITE of element
//                   5 is in the issue register until L - 1 cycles after the last
//                   WRITE of the batch was there. The sequencer marks the test lost
//                   when it sees the cluster hold (cl_hold) while this is high.
//   ift_end         One-cycle pulse, the batch is over. RELEASE_ALL has reached
//                   every collar of the cluster and the last slot has returned.
//   ift_early       With ift_end, the batch ended before its last op because of
//                   ift_stop or a hold, so its reads or check prove nothing.
//   ift_held        With ift_end, a hold ended the batch early.
//   ift_rom_fail    With ift_end on an R32 controller, the SIGCHECK failed.
//
// The controller sends TRANSPARENT (SRAM) or ENABLE (R32) for ift_mem, runs
// TMC_PROGRAM or ROM read in fast-row order and ignores CFG, PAUSE, DIAG_START
// and STOP_AT. The batch writes no FIFO entry and counts no failing cycle, and
// batch_done, batch_checked, batch_fail, batch_early, list_stop, fail_evt,
// overflow_evt and repair_report stay low for it. busy and CTRL_STATUS show it.
// A hold ends it as any batch, setting WRAPPER_ABORT.

// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNUSEDPARAM
