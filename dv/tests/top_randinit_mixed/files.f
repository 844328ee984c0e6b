-f dv/tb/files.f
+test=random_mixed
