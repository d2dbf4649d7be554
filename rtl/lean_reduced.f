+incdir+rtl/include
// common
rtl/common/wm_sync2.v
rtl/common/wm_rst_sync.v
rtl/common/wm_clk_gate.v
rtl/common/wm_latch_reg.v
// access
rtl/access/wm_tap.v
rtl/access/wm_wsp_net.v
rtl/access/wm_wbr.v
rtl/access/wm_wdr_reg.v
rtl/access/wm_wrapper.v
// core
rtl/core/wm_reg_xing.v
rtl/core/wm_regmap_field.v
rtl/core/wm_regmap.v
rtl/core/wm_sched.v
rtl/core/wm_infield_seq.v
rtl/core/wm_cluster.v
rtl/core/wm_mbist_core.v
rtl/core/wm_mbist_lean.v
// bist
rtl/bist/wm_gated_reg.v
rtl/bist/wm_prog_store.v
rtl/bist/wm_addr_gen.v
rtl/bist/wm_march_engine.v
rtl/bist/wm_lag.v
rtl/bist/wm_diag.v
rtl/bist/wm_ctrl.v
// collar
rtl/collar/wm_spine.v
rtl/collar/wm_secded_enc.v
rtl/collar/wm_secded_dec.v
rtl/collar/wm_collar_test.v
rtl/collar/wm_collar_s72.v
rtl/collar/wm_collar_t128.v
rtl/collar/wm_collar_s32.v
rtl/collar/wm_collar_r32.v
