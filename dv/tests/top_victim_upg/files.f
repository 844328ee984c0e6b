-f dv/tb/files.f
+test=victim_upg
