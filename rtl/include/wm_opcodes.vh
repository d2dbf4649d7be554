// Opcodes, codes and microcode fields

// Every module includes the whole set and uses a few of its constants and
// function arguments, so unused names here are expected.
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL

// TAP instructions
localparam integer TAP_IR_W = 4;
localparam [TAP_IR_W-1:0] TAP_IR_IDCODE = 4'b0001;
localparam [TAP_IR_W-1:0] TAP_IR_SEGSEL = 4'b0100;
localparam [TAP_IR_W-1:0] TAP_IR_WIR = 4'b0101;
localparam [TAP_IR_W-1:0] TAP_IR_WDR = 4'b0110;
localparam [TAP_IR_W-1:0] TAP_IR_XFR = 4'b0111;
localparam [TAP_IR_W-1:0] TAP_IR_BYPASS = 4'b1111;
localparam [TAP_IR_W-1:0] TAP_IR_CAPTURE = 4'b0001;
localparam [31:0] TAP_IDCODE_DEFAULT = 32'h1574_D001;
localparam [31:0] TAP_IDCODE_LEAN = 32'h1574_E001;

// Wrapper instructions
localparam integer WIR_W = 3;
localparam [WIR_W-1:0] WIR_BYPASS = 3'b000;
localparam [WIR_W-1:0] WIR_PRELOAD = 3'b001;
localparam [WIR_W-1:0] WIR_SAFE = 3'b010;
localparam [WIR_W-1:0] WIR_CLAMP = 3'b011;
localparam [WIR_W-1:0] WIR_INTEST = 3'b100;
localparam [WIR_W-1:0] WIR_REGACC = 3'b101;

// WDR_REG fields
localparam integer WDR_REG_W = 44;
localparam integer WDR_CAPTURED_BIT = 0;
localparam integer WDR_DATA_LSB = 1;
localparam integer WDR_ERROR_BIT = 33;
localparam integer WDR_REFUSED_BIT = 34;
localparam integer WDR_ADDR_LSB = 33;
localparam integer WDR_WRITE_BIT = 43;
localparam integer REG_ADDR_W = 10;
localparam integer REG_DATA_W = 32;

// INTEST register fields
localparam integer INTEST_W = 77;
localparam integer INTEST_DATA_W = 72;
localparam integer INTEST_COLLAR_LSB = 72;
localparam integer INTEST_COLLAR_W = 4;
localparam integer INTEST_SELECT_BIT = 76;

// Spine ops
localparam integer OP_W = 2;
localparam [OP_W-1:0] OP_IDLE = 2'd0;
localparam [OP_W-1:0] OP_READ = 2'd1;
localparam [OP_W-1:0] OP_WRITE = 2'd2;
localparam [OP_W-1:0] OP_CMD = 2'd3;

// Spine commands, in address bits 6:4, collar index in bits 3:0
localparam integer CMD_LSB = 4;
localparam integer CMD_W = 3;
localparam integer CMD_IDX_W = 4;
localparam [CMD_W-1:0] CMD_NOP = 3'd0;
localparam [CMD_W-1:0] CMD_ENABLE = 3'd1;
localparam [CMD_W-1:0] CMD_RELEASE_ALL = 3'd2;
localparam [CMD_W-1:0] CMD_SIGCHECK = 3'd3;
localparam [CMD_W-1:0] CMD_TRANSPARENT = 3'd4;

// March element fields
localparam integer ELEM_W = 20;
localparam integer ELEM_PAUSE_BIT = 19;
localparam integer ELEM_LAST_BIT = 18;
localparam integer ELEM_DOWN_BIT = 17;
localparam integer ELEM_NOPS_LSB = 14;
localparam integer ELEM_NOPS_W = 3;
localparam integer ELEM_COUNT_W = 16;
localparam integer ELEM_MAX_OPS = 6;
localparam integer ELEM_IDX_W = 5;
localparam integer OP_IDX_W = 3;
localparam integer PAUSE_W = 16;
localparam integer PAUSE_SHIFT_W = 4;

// Program selection
localparam integer ALGO_W = 6;
localparam integer ALGO_STORE_BIT = 5;
localparam integer NUM_BUILTIN = 5;
localparam integer PROG_WORDS = 24;
localparam integer FETCH_ADDR_W = 6;
localparam integer PROG_ADDR_W = 5;
localparam [ALGO_W-1:0] ALGO_MATS_PLUS = 6'd0;
localparam [ALGO_W-1:0] ALGO_MARCH_CM = 6'd1;
localparam [ALGO_W-1:0] ALGO_MARCH_SS = 6'd2;
localparam [ALGO_W-1:0] ALGO_MARCH_SSR = 6'd3;
localparam [ALGO_W-1:0] ALGO_ROM_READ = 6'd4;

// Address orders and backgrounds
localparam integer ORDER_W = 2;
localparam integer BG_W = 2;
localparam [1:0] ORDER_FAST_ROW = 2'd0;
localparam [1:0] ORDER_FAST_COL = 2'd1;
localparam [1:0] ORDER_COMPLEMENT = 2'd2;
localparam [1:0] BG_SOLID = 2'd0;
localparam [1:0] BG_CHECKER = 2'd1;
localparam [1:0] BG_ROW_STRIPE = 2'd2;
localparam [1:0] BG_COL_STRIPE = 2'd3;

// Memory result codes
localparam integer RES_W = 4;
localparam [RES_W-1:0] RES_NOT_RUN = 4'd0;
localparam [RES_W-1:0] RES_PASS = 4'd1;
localparam [RES_W-1:0] RES_FAIL = 4'd2;
localparam [RES_W-1:0] RES_REPAIRED = 4'd3;
localparam [RES_W-1:0] RES_UNREPAIRABLE = 4'd4;
localparam [RES_W-1:0] RES_ABORTED = 4'd5;
localparam [RES_W-1:0] RES_QUEUED = 4'd6;
localparam [RES_W-1:0] RES_TESTING = 4'd7;
localparam [RES_W-1:0] RES_FAIL_NOT_REPRODUCED = 4'd10;

// Controller states seen in CTRL_STATUS
localparam integer CST_W = 3;
localparam [CST_W-1:0] CST_IDLE = 3'd0;
localparam [CST_W-1:0] CST_ADMIT = 3'd1;
localparam [CST_W-1:0] CST_SETUP = 3'd2;
localparam [CST_W-1:0] CST_RUN = 3'd3;
localparam [CST_W-1:0] CST_PAUSE = 3'd4;
localparam [CST_W-1:0] CST_DRAIN = 3'd5;
localparam [CST_W-1:0] CST_STOPPED = 3'd6;
localparam [CST_W-1:0] CST_REPAIR = 3'd7;

// Start refusal reasons
localparam integer RUN_ERR_W = 3;
localparam [RUN_ERR_W-1:0] RUN_ERR_NONE = 3'd0;
localparam [RUN_ERR_W-1:0] RUN_ERR_ACTIVE = 3'd1;
localparam [RUN_ERR_W-1:0] RUN_ERR_NOT_READY = 3'd2;
localparam [RUN_ERR_W-1:0] RUN_ERR_FUSE = 3'd3;
localparam [RUN_ERR_W-1:0] RUN_ERR_ALGO = 3'd4;
localparam [RUN_ERR_W-1:0] RUN_ERR_HELD = 3'd5;
localparam [RUN_ERR_W-1:0] RUN_ERR_INFIELD = 3'd6;

// Power weights
localparam integer WEIGHT_W = 4;
localparam integer BUDGET_W = 10;
localparam integer FIFO_DEPTH = 4;
localparam integer DROP_W = 16;
localparam integer DIAG_N_W = 16;
localparam integer DIAG_COUNT_W = 3;

// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNUSEDPARAM
