+define+SM_ROT_TOP
-f dv/tb/tb.f
