rtl/mbf_pkg.sv
rtl/mbf_ram_tp.sv
-f dv/models/models.f
rtl/mbf_tap_delay.sv
dv/unit/dbuf/tb_tap_delay.sv
