-f dv/tb/files.f
+test=wb_busy_bank
