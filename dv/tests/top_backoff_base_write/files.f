-f dv/tb/files.f
+test=backoff_base_write
