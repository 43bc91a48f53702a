-F common.f
-F ingress.f
-F tracker.f
-F flush.f
-F sched.f
-F route.f
-F regs.f
-F outbound.f
-F drain.f
-F mirror.f
gdv_top.sv
