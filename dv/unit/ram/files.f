rtl/mbf_pkg.sv
rtl/mbf_ram_sp.sv
rtl/mbf_ram_tp.sv
-f dv/models/models.f
dv/unit/ram/tb_ram_sp_check.sv
dv/unit/ram/tb_ram.sv
