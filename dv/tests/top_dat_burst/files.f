-f dv/tb/files.f
+test=dat_burst
