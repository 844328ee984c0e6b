-f dv/tb/files.f
+test=wb_full_buffer
