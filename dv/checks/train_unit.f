-f dv/unit/train/tb.f
-f dv/checks/train_queue.f
