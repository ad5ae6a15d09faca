rtl/mbf_pkg.sv
dv/models/mbf_sram_1p_model.sv
dv/models/mbf_sram_2p_model.sv
dv/models/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
rtl/mbf_ram_sp.sv
rtl/mbf_comp.sv
dv/formal/comp/mbf_comp_shadow.sv
dv/formal/comp/mbf_comp_checker.sv
dv/formal/comp/tb_mbf_comp_checker.sv
