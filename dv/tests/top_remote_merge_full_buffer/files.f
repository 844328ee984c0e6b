-f dv/tb/files.f
+test=remote_merge_full_buffer
