rtl/mbf_pkg.sv
rtl/mbf_delay_pkg.sv
rtl/mbf_dma_pkg.sv
rtl/mbf_seq_pkg.sv
rtl/mbf_apod_pkg.sv
rtl/mbf_ram_sp.sv
rtl/mbf_ram_tp.sv
rtl/mbf_regs_ram.sv
rtl/mbf_regs_coef.sv
rtl/mbf_regs_csr.sv
rtl/mbf_regs_bank.sv
rtl/mbf_regs.sv
rtl/mbf_seq_intake.sv
rtl/mbf_seq_walk.sv
rtl/mbf_seq_decide.sv
rtl/mbf_seq_queue.sv
rtl/mbf_seq.sv
rtl/mbf_lctx.sv
rtl/mbf_cond.sv
rtl/mbf_dbuf_chan.sv
rtl/mbf_dbuf.sv
rtl/mbf_delay_mul.sv
rtl/mbf_isqrt.sv
rtl/mbf_delay_frac.sv
rtl/mbf_delay_track.sv
rtl/mbf_delay_pair.sv
rtl/mbf_delay_const.sv
rtl/mbf_delay_setup.sv
rtl/mbf_delay.sv
rtl/mbf_apod_recip.sv
rtl/mbf_apod_line.sv
rtl/mbf_apod_accept.sv
rtl/mbf_apod_eval.sv
rtl/mbf_apod_geo.sv
rtl/mbf_apod_sched.sv
rtl/mbf_apod_out.sv
rtl/mbf_apod.sv
rtl/mbf_cordic.sv
rtl/mbf_rot_nco.sv
rtl/mbf_rot_lane.sv
rtl/mbf_rot.sv
rtl/mbf_sum_tree.sv
rtl/mbf_sum.sv
rtl/mbf_cic.sv
rtl/mbf_fir.sv
rtl/mbf_bfilt.sv
rtl/mbf_comp.sv
rtl/mbf_tap_delay.sv
rtl/mbf_dma_issue.sv
rtl/mbf_dma_resp.sv
rtl/mbf_dma_pack.sv
rtl/mbf_dma_wchan.sv
rtl/mbf_dma.sv
rtl/mbf_reset.sv
rtl/mbf_top.sv
