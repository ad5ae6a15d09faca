rtl/mbf_pkg.sv
rtl/mbf_delay_pkg.sv
rtl/mbf_ram_sp.sv
-f dv/models/models.f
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
rtl/mbf_cordic.sv
rtl/mbf_rot_nco.sv
rtl/mbf_rot_lane.sv
rtl/mbf_rot.sv
dv/unit/front/tb_front.sv
