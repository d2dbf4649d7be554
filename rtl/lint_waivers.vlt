// Lint waivers
`verilator_config

// Shared localparam files are included by every module that needs one of their values, so
// most inclusions leave some values unused.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"

// The enable latch of the clock gate wrapper and the latch word wrapper hold the design's
// intended latches.
lint_off -rule LATCH -file "*rtl/common/wm_clk_gate.v"
lint_off -rule LATCH -file "*rtl/common/wm_latch_reg.v"
