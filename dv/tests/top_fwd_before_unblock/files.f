-f dv/tb/files.f
+test=fwd_before_unblock
