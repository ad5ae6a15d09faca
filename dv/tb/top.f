-f rtl/mbf.f
-f dv/models/models.f
-f dv/tb/files.f
