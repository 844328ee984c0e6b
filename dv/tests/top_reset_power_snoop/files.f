-f dv/tb/files.f
+test=reset_power_snoop
