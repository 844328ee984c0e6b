-f dv/tb/files.f
+test=nack8
