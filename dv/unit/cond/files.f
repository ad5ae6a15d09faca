rtl/mbf_pkg.sv
rtl/mbf_cond.sv
dv/unit/cond/tb_cond.sv
