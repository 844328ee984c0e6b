-f dv/tb/files.f
+test=faults
+faults=2
+ops=1500
+remote_ops=3000
+pool=64
+conflict=20
