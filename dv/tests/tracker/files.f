-f dv/tests/tracker/sources.f
