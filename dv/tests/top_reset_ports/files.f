-f dv/tb/files.f
+test=reset_ports
