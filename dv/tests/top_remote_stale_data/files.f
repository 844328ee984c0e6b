-f dv/tb/files.f
+test=remote_stale_data
