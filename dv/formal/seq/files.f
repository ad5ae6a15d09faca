rtl/mbf_pkg.sv
rtl/mbf_seq.sv
dv/formal/seq/mbf_seq_shadow.sv
dv/formal/seq/mbf_seq_checker.sv
dv/formal/seq/tb_mbf_seq_checker.sv
