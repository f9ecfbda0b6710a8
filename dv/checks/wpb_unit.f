-f dv/unit/wpb/tb.f
-f dv/checks/wpb.f
