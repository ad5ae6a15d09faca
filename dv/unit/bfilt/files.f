rtl/mbf_pkg.sv
rtl/mbf_cic.sv
rtl/mbf_fir.sv
rtl/mbf_bfilt.sv
dv/unit/bfilt/tb_bfilt.sv
