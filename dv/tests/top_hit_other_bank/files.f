-f dv/tb/files.f
+test=hit_other_bank
