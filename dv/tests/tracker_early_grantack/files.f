-f dv/tests/tracker/sources.f
+case=grantack_before_data
