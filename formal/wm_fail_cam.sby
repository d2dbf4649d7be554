# The CAM entries are latch words behind a staged write register. They are replaced by
# formal/wm_latch_reg_model.v, the cycle model of a latch word whose data comes from a flop
# loaded on the same edge, as in the diagnosis FIFO proof. formalff -declockgate turns each
# flop behind a latch-based clock gate, the staged write register included, into a flop with
# that gate's enable on the ungated clock, so the proof runs in single-clock mode.

# The CAM is proved at the T128 shape, the smaller of the two repairable shapes. The S72
# shape (2 spare rows) is not proved, because the harness's repairability search takes one
# spare row.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang wm_gated_reg.v wm_clk_gate.v wm_latch_reg_model.v wm_fail_cam.v wm_fail_cam_check.sv --top wm_fail_cam_check
prep -top wm_fail_cam_check
flatten
formalff -declockgate
opt_clean

[files]
../rtl/include/wm_shapes.vh
../rtl/include/wm_repair.vh
../rtl/common/wm_clk_gate.v
../rtl/bist/wm_gated_reg.v
../rtl/repair/wm_fail_cam.v
wm_latch_reg_model.v
wm_fail_cam_check.sv
