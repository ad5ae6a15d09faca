rtl/mbf_pkg.sv
rtl/mbf_seq_pkg.sv
rtl/mbf_ram_sp.sv
dv/models/mbf_sram_1p_model.sv
dv/models/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/mbf_regs_ram.sv
rtl/mbf_regs_coef.sv
rtl/mbf_regs_csr.sv
rtl/mbf_regs_bank.sv
rtl/mbf_regs.sv
rtl/mbf_lctx.sv
rtl/mbf_seq_intake.sv
rtl/mbf_seq_walk.sv
rtl/mbf_seq_decide.sv
rtl/mbf_seq_queue.sv
rtl/mbf_seq.sv
dv/unit/seq/tb_mbf_seq.sv
