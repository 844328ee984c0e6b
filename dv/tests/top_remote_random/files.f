-f dv/tb/files.f
+test=remote_random
+round_trip=120
