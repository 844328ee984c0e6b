-f dv/tb/files.f
+test=read_miss
