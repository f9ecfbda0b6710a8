-f dv/unit/mpt/tb.f
-f dv/checks/mpt_ulist.f
-f dv/checks/mpt.f
