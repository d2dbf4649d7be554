+incdir+dv/tb
+incdir+dv/tests/cases
dv/tb/wm_sram_sp.sv
dv/tb/wm_sram_tp.sv
dv/tb/wm_efuse_model.sv
dv/tb/wm_rom_model.sv
dv/tb/wm_port_checks.sv
dv/tb/wm_cover.sv
dv/tb/wm_ift_system.sv
dv/tb/tb_top.sv
dv/openocd/wm_rbb.c
-f dv/sva/sva.f
