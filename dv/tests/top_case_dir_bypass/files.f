-f dv/tb/files.f
+test=case_dir_bypass
