-f dv/tb/files.f
+test=hit_rdx
