+incdir+rtl/include
rtl/common/wm_clk_gate.v
rtl/collar/wm_secded_enc.v
rtl/collar/wm_secded_dec.v
rtl/collar/wm_collar_test.v
rtl/collar/wm_collar_s72.v
rtl/collar/wm_collar_t128.v
rtl/collar/wm_collar_s32.v
rtl/collar/wm_spine.v
dv/sva/wm_collar_sva.sv
dv/unit/collar_infield/tb_collar_infield.sv
