-f dv/tb/files.f
+test=wb_fwd_l1_wb
