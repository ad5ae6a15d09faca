-f rtl/mbf_min.f
-f dv/models/models.f
-f dv/tb/files.f
