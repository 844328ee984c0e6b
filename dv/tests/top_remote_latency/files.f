-f dv/tb/files.f
+test=remote_latency
+round_trip=80
