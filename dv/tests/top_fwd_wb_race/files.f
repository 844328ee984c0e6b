-f dv/tb/files.f
+test=fwd_wb_race
