-f dv/tb/files.f
+test=wb_inv_buffer
