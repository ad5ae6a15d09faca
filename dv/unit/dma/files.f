rtl/mbf_pkg.sv
rtl/mbf_dma_pkg.sv
-f dv/models/models.f
rtl/mbf_ram_tp.sv
rtl/mbf_dma_pack.sv
rtl/mbf_dma_issue.sv
rtl/mbf_dma_resp.sv
rtl/mbf_dma_wchan.sv
rtl/mbf_dma.sv
dv/unit/dma/tb_dma.sv
