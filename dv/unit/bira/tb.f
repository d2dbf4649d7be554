+incdir+rtl/include
rtl/common/wm_clk_gate.v
rtl/common/wm_latch_reg.v
rtl/bist/wm_gated_reg.v
rtl/repair/wm_fail_cam.v
rtl/repair/wm_spare_rec.v
rtl/repair/wm_bira_order.v
rtl/repair/wm_bira_assign.v
rtl/repair/wm_bira.v
rtl/repair/wm_repair_an.v
dv/sva/wm_repair_sva.sv
dv/unit/bira/tb_bira.sv
