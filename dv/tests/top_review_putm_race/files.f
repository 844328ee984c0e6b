-f dv/tb/files.f
+test=review_putm_race
