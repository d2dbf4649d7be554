+incdir+rtl/include
rtl/repair/wm_repair_an.v
dv/unit/bira/tb_bira.sv
