dv/sva/wm_access_sva.sv
dv/sva/wm_collar_sva.sv
dv/sva/wm_core_sva.sv
dv/sva/wm_bist_sva.sv
dv/sva/wm_repair_sva.sv
dv/sva/wm_repair_chain_sva.sv
dv/sva/wm_repair_seq_sva.sv
dv/sva/wm_infield_sva.sv
