-f dv/tb/files.f
+test=case_putm_before_forward
