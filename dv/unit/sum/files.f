rtl/mbf_pkg.sv
rtl/mbf_sum_tree.sv
rtl/mbf_sum.sv
dv/unit/sum/tb_mbf_sum.sv
