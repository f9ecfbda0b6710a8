-f dv/unit/ftq/tb.f
-f dv/checks/ftq.f
