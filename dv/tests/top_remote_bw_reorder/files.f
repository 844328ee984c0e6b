-f dv/tb/files.f
+test=remote_bw_reorder
+round_trip=120
