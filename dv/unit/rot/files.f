rtl/mbf_pkg.sv
rtl/mbf_cordic.sv
rtl/mbf_rot_lane.sv
rtl/mbf_rot_nco.sv
rtl/mbf_rot.sv
dv/unit/rot/tb_mbf_rot.sv
