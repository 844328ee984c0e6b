-f dv/tb/files.f
+test=remote_corrupt_data
