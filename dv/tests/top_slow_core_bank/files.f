-f dv/tb/files.f
+test=slow_core_bank
