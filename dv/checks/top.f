-f dv/tb/tb.f
-f dv/checks/ras.f
-f dv/checks/wpb.f
-f dv/checks/mpt_ulist.f
-f dv/checks/mpt.f
-f dv/checks/train_queue.f
