-f dv/tb/files.f
+test=gack_same_cycle
