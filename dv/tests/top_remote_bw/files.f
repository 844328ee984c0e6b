-f dv/tb/files.f
+test=remote_bw
+fabric_lat=60
