-f dv/tb/files.f
+test=review_b
