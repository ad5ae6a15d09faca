rtl/mbf_pkg.sv
rtl/mbf_lctx.sv
dv/unit/seq/tb_mbf_lctx.sv
