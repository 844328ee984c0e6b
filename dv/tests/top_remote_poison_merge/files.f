-f dv/tb/files.f
+test=remote_poison_merge
