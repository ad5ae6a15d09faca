rtl/mbf_pkg.sv
rtl/mbf_ram_sp.sv
-f dv/models/models.f
rtl/mbf_dbuf_chan.sv
rtl/mbf_dbuf.sv
dv/unit/dbuf/tb_dbuf.sv
