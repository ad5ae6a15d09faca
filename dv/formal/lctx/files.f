rtl/mbf_pkg.sv
rtl/mbf_lctx.sv
dv/formal/lctx/mbf_lctx_shadow.sv
dv/formal/lctx/mbf_lctx_checker.sv
dv/formal/lctx/tb_mbf_lctx_checker.sv
