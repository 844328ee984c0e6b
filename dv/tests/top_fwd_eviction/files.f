-f dv/tb/files.f
+test=fwd_eviction
