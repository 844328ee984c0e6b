-f dv/tb/files.f
+test=case_model_reset_late_owner_store
