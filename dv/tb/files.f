--timescale 1ns/1ps
+incdir+dv/tb
+incdir+dv/tests/top
dv/tb/mbf_tb_pkg.sv
dv/tb/mbf_apb_master.sv
dv/tb/mbf_axi_slave_mem.sv
dv/tb/mbf_adc_model.sv
dv/tb/mbf_tx_model.sv
dv/tb/mbf_scoreboard.sv
dv/tb/mbf_tb_top.sv
