-f dv/tb/files.f
+test=grant_none
