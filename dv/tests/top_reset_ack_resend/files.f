-f dv/tb/files.f
+test=reset_ack_resend
