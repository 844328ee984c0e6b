-f dv/tb/files.f
+test=capped_window
