-f dv/tb/files.f
+test=backoff_cap
