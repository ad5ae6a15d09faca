rtl/mbf_pkg.sv
rtl/mbf_delay_pkg.sv
rtl/mbf_delay_mul.sv
rtl/mbf_isqrt.sv
rtl/mbf_delay_frac.sv
rtl/mbf_delay_track.sv
rtl/mbf_delay_pair.sv
rtl/mbf_delay_const.sv
rtl/mbf_delay_setup.sv
rtl/mbf_delay.sv
dv/unit/delay/tb_delay.sv
