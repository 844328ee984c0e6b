-f dv/tb/files.f
+test=wb_l1_victim
