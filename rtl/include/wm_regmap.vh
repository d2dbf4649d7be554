// Register addresses and fields, word offsets

// Every module includes the whole set and uses a few of its constants and
// function arguments, so unused names here are expected.
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL

localparam [9:0] REG_ID = 10'h000;
localparam [9:0] REG_BUILD = 10'h001;
localparam [9:0] REG_RUN_CTRL = 10'h002;
localparam [9:0] REG_STATUS = 10'h003;
localparam [9:0] REG_RUN_ERR = 10'h004;
localparam [9:0] REG_IRQ_STATUS = 10'h005;
localparam [9:0] REG_IRQ_ENABLE = 10'h006;
localparam [9:0] REG_BUDGET = 10'h007;
localparam [9:0] REG_RUN_SEL0 = 10'h008;
localparam [9:0] REG_RUN_SEL1 = 10'h009;
localparam [9:0] REG_FUSE_CTRL = 10'h00A;
localparam [9:0] REG_FUSE_STATUS = 10'h00B;
localparam [9:0] REG_REPAIR_SEL = 10'h00C;
localparam [9:0] REG_REPAIR_DATA0 = 10'h00D;
localparam [9:0] REG_REPAIR_DATA1 = 10'h00E;
localparam [9:0] REG_WEIGHT0 = 10'h010;
localparam [9:0] REG_RESULT0 = 10'h018;
localparam [9:0] REG_PROG0 = 10'h020;
localparam [9:0] REG_IFT_CTRL = 10'h038;
localparam [9:0] REG_IFT_PERIOD = 10'h039;
localparam [9:0] REG_IFT_WAIT = 10'h03A;
localparam [9:0] REG_IFT_ELIG0 = 10'h03B;
localparam [9:0] REG_IFT_ELIG1 = 10'h03C;
localparam [9:0] REG_IFT_FAIL0 = 10'h03D;
localparam [9:0] REG_IFT_FAIL1 = 10'h03E;
localparam [9:0] REG_IFT_STATUS = 10'h03F;
localparam [9:0] REG_CTRL0 = 10'h040;
localparam integer REG_CTRL_STRIDE = 16;
localparam integer NUM_WEIGHT_REGS = 8;
localparam integer NUM_RESULT_REGS = 8;

// Register requesters, APB first, then the WDR_REG of each cluster
localparam integer NUM_REQ = 1 + MAX_CLUSTERS;

// Controller register offsets inside a controller block
localparam [3:0] CREG_CFG = 4'h0;
localparam [3:0] CREG_PAUSE = 4'h1;
localparam [3:0] CREG_DIAG_START = 4'h2;
localparam [3:0] CREG_STOP_AT = 4'h3;
localparam [3:0] CREG_DIAG_HEAD = 4'h4;
localparam [3:0] CREG_DIAG_MAP = 4'h5;
localparam [3:0] CREG_DIAG_STATUS = 4'h6;
localparam [3:0] CREG_READOUT_CTRL = 4'h7;
localparam [3:0] CREG_READOUT_DATA = 4'h8;
localparam [3:0] CREG_CTRL_STATUS = 4'h9;
localparam [3:0] CREG_REPAIR_STATUS = 4'hA;
localparam integer CREG_COUNT = 11;

localparam [31:0] REG_ID_VALUE = 32'h574D_0100;
localparam [9:0] BUDGET_RESET = 10'h3FF;
localparam [31:0] WEIGHT_RESET = 32'h1111_1111;
localparam [15:0] PAUSE_RESET = 16'h0100;

// RUN_CTRL fields
localparam integer RUN_CTRL_START_BIT = 0;
localparam integer RUN_CTRL_ABORT_ALL_BIT = 1;
localparam integer RUN_CTRL_ABORT_LSB = 4;

// STATUS fields
localparam integer STATUS_BUSY_LSB = 0;
localparam integer STATUS_DONE_LSB = 4;
localparam integer STATUS_REPAIR_READY_BIT = 8;
localparam integer STATUS_FUSE_BUSY_BIT = 9;
localparam integer STATUS_ABORTED_BIT = 10;

// IRQ_STATUS fields
localparam integer IRQ_W = 12;
localparam integer IRQ_DONE_LSB = 0;
localparam integer IRQ_FAIL_BIT = 4;
localparam integer IRQ_UNREPAIRABLE_BIT = 5;
localparam integer IRQ_OVERFLOW_BIT = 6;
localparam integer IRQ_FUSE_DONE_BIT = 7;
localparam integer IRQ_FUSE_ERR_BIT = 8;
localparam integer IRQ_ABORT_BIT = 9;
localparam integer IRQ_IFT_FAIL_BIT = 10;
localparam integer IRQ_IFT_OTHER_BIT = 11;

// CFG fields
localparam integer CFG_ALGO_LSB = 0;
localparam integer CFG_ORDER_LSB = 6;
localparam integer CFG_BG_LSB = 8;
localparam integer CFG_STOP_ON_FAIL_BIT = 10;
localparam integer CFG_STOP_AT_EN_BIT = 11;
localparam integer CFG_PAUSE_SHIFT_LSB = 12;
localparam integer CFG_BASE_W = 16;
localparam integer CFG_REPAIR_BIT = 16;
localparam integer CFG_W = 17;

// BUILD fields
localparam integer BUILD_CLUSTERS_LSB = 0;
localparam integer BUILD_MEMS_LSB = 4;
localparam integer BUILD_FULL_BIT = 16;
localparam integer BUILD_INFIELD_BIT = 17;
localparam integer BUILD_SHAPES_LSB = 18;
localparam integer BUILD_SHAPE_W = 2;

// FUSE_CTRL and FUSE_STATUS fields
localparam integer FUSE_CTRL_PROGRAM_BIT = 0;
localparam integer FSTAT_USED_LSB = 0;
localparam integer FSTAT_NO_ROOM_BIT = 16;
localparam integer FSTAT_VERIFY_ERR_BIT = 17;
localparam integer FSTAT_BAD_INDEX_BIT = 18;
localparam integer FSTAT_SKIPPED_BIT = 19;
localparam integer FSTAT_FLAGS_W = 4;

// REPAIR_SEL and REPAIR_DATA fields
localparam integer RSEL_MEM_LSB = 0;
localparam integer RSEL_GO_BIT = 8;
localparam integer RDATA_FIELD_W = 16;
localparam integer RDATA_ADDR_LSB = 0;
localparam integer RDATA_VALID_BIT = 12;
localparam integer RDATA_PENDING_BIT = 13;
localparam integer RDATA_TEST_BIT = 14;

// REPAIR_STATUS fields
localparam integer RSTAT_MEM_LSB = 0;
localparam integer RSTAT_OUTCOME_LSB = 4;
localparam integer RSTAT_NEW_LSB = 8;
localparam integer RSTAT_BAD_LSB = 12;
localparam integer RSTAT_SUPERSEDED_LSB = 16;
localparam integer RSTAT_W = 20;

// Result flag of a FAIL whose main pass captured no fail cell
localparam integer RES_NOT_REPRODUCED_BIT = 3;

// STOP_AT and DIAG_HEAD fields
localparam integer DIAG_ADDR_LSB = 0;
localparam integer DIAG_ELEM_LSB = 11;
localparam integer DIAG_OP_LSB = 16;
localparam integer DIAG_VALID_BIT = 31;
localparam integer STOP_AT_W = 19;

// DIAG_STATUS fields
localparam integer DSTAT_COUNT_LSB = 0;
localparam integer DSTAT_OVERFLOW_BIT = 3;
localparam integer DSTAT_STOPPED_BIT = 4;
localparam integer DSTAT_FILLED_BIT = 5;
localparam integer DSTAT_DROPPED_LSB = 16;

// READOUT_CTRL fields
localparam integer ROUT_COLLAR_LSB = 0;
localparam integer ROUT_COLLAR_W = 4;
localparam integer ROUT_WINDOW_LSB = 4;
localparam integer ROUT_WINDOW_W = 2;
localparam integer ROUT_W = 6;
localparam integer ROUT_GO_BIT = 8;

// In-field register fields
localparam integer IFT_CTRL_ENABLE_BIT = 0;
localparam integer IFT_CTRL_KICK_BIT = 1;
localparam integer IFT_CTRL_LOSS_ACK_BIT = 2;
localparam integer IFT_PERIOD_W = 16;
localparam integer IFT_WAIT_W = 20;
localparam [19:0] IFT_WAIT_RESET = 20'h0_1000;
localparam integer IFT_STAT_BUSY_BIT = 0;
localparam integer IFT_STAT_LOST_BIT = 1;
localparam integer IFT_STAT_OUTCOME_LSB = 4;
localparam integer IFT_STAT_MEMORY_LSB = 8;
localparam integer IFT_STAT_COUNT_LSB = 16;
localparam integer IFT_COUNT_W = 16;

// CTRL_STATUS fields
localparam integer CSTAT_STATE_LSB = 0;
localparam integer CSTAT_ELEM_LSB = 3;
localparam integer CSTAT_BUSY_BIT = 8;
localparam integer CSTAT_WRAPPER_ABORT_BIT = 9;

// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNUSEDPARAM
