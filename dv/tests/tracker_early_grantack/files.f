-f dv/tests/tracker/files.f
+case=grantack_before_data
