-f dv/tb/files.f
+test=remote_victim_wbb_full
