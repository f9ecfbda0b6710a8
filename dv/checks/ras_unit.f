-f dv/unit/ras/tb.f
-f dv/checks/ras.f
