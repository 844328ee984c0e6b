-f dv/tb/files.f
+test=ecc
