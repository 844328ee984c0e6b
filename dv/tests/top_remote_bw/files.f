-f dv/tb/files.f
+test=remote_bw
+round_trip=120
