+define+BD_REDUCED
-f dv/tests/data_array/files.f
