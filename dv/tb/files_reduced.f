+define+BV_REDUCED
-f dv/tb/files.f
