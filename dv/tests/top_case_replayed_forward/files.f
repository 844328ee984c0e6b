-f dv/tb/files.f
+test=case_replayed_forward
