-f dv/tb/files.f
+test=esc_threshold_write
