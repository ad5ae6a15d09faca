rtl/mbf_pkg.sv
rtl/mbf_dma_pkg.sv
rtl/mbf_ram_tp.sv
rtl/mbf_dma_pack.sv
rtl/mbf_dma_issue.sv
rtl/mbf_dma_resp.sv
rtl/mbf_dma_wchan.sv
rtl/mbf_dma.sv
dv/formal/dma/mbf_dma_shadow.sv
dv/formal/dma/mbf_dma_checker.sv
dv/formal/dma/tb_mbf_dma_checker.sv
