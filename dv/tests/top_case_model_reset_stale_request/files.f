-f dv/tb/files.f
+test=case_model_reset_stale_request
