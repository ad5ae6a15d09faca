rtl/mbf_pkg.sv
rtl/mbf_seq_pkg.sv
rtl/mbf_seq_intake.sv
rtl/mbf_seq_walk.sv
rtl/mbf_seq_decide.sv
rtl/mbf_seq_queue.sv
rtl/mbf_seq.sv
dv/formal/seq/mbf_seq_shadow.sv
dv/formal/seq/mbf_seq_checker.sv
dv/formal/seq/tb_mbf_seq_checker.sv
