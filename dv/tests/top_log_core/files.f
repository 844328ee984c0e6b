-f dv/tb/files.f
+test=log_core
