-f dv/tb/files.f
+test=case_srsp_order
