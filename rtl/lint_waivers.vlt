// Lint waivers
`verilator_config

// Shared localparam files are included by every module that needs one of their values, so
// most inclusions leave some values unused.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"

// The enable latch of the clock gate wrapper is the design's one intended latch.
lint_off -rule LATCH -file "*rtl/common/wm_clk_gate.v"
