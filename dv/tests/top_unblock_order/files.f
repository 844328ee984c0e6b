-f dv/tb/files.f
+test=unblock_order
