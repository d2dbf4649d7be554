+incdir+rtl/include
rtl/common/wm_clk_gate.v
rtl/bist/wm_gated_reg.v
rtl/core/wm_infield_seq.v
dv/sva/wm_infield_sva.sv
dv/unit/infield_seq/tb_infield_seq.sv
