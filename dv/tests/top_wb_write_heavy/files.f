-f dv/tb/files.f
+test=wb_write_heavy
