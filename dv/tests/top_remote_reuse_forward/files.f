-f dv/tb/files.f
+test=remote_reuse_forward
