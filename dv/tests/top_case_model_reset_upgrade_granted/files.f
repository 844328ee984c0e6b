-f dv/tb/files.f
+test=case_model_reset_upgrade_granted
