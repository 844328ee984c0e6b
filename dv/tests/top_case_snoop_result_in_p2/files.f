-f dv/tb/files.f
+test=case_snoop_result_in_p2
