rtl/mbf_pkg.sv
rtl/mbf_apod_pkg.sv
dv/models/mbf_sram_1p_model.sv
dv/models/mbf_sram_2p_model.sv
dv/models/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
rtl/mbf_ram_tp.sv
rtl/mbf_apod_recip.sv
rtl/mbf_apod_line.sv
rtl/mbf_apod_accept.sv
rtl/mbf_apod_eval.sv
rtl/mbf_apod_geo.sv
rtl/mbf_apod_sched.sv
rtl/mbf_apod_out.sv
rtl/mbf_apod.sv
dv/unit/apod/tb_mbf_apod.sv
