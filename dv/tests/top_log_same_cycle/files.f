-f dv/tb/files.f
+test=log_same_cycle
