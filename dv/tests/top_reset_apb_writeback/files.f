-f dv/tb/files.f
+test=reset_apb_writeback
