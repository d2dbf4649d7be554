+incdir+rtl/include
rtl/common/wm_clk_gate.v
rtl/common/wm_latch_reg.v
rtl/bist/wm_gated_reg.v
rtl/bist/wm_addr_gen.v
rtl/bist/wm_march_engine.v
rtl/bist/wm_lag.v
rtl/bist/wm_diag.v
rtl/bist/wm_repair_seq.v
rtl/bist/wm_ctrl.v
rtl/bist/wm_prog_store.v
dv/sva/wm_bist_sva.sv
dv/unit/march/tb_march_rom.sv
dv/unit/march/tb_march_ift.sv
dv/unit/march/tb_march_end.sv
dv/unit/march/tb_march.sv
