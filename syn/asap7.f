../rtl/gdv_pkg.sv
../rtl/gdv_reset_sync.sv
../rtl/gdv_fifo.sv
../rtl/gdv_rr_arb.sv
../rtl/gdv_sched_queue.sv
../rtl/gdv_apb_access.sv
../rtl/asap7/gdv_ram_1r1w_tiled.sv
../rtl/asap7/gdv_ram_1r1w.sv
../rtl/asap7/gdv_ram_sp_tiled.sv
../rtl/asap7/gdv_ram_sp.sv
-F ../rtl/ingress.f
-F ../rtl/tracker.f
-F ../rtl/flush.f
-F ../rtl/sched.f
-F ../rtl/route.f
-F ../rtl/regs.f
-F ../rtl/outbound.f
-F ../rtl/drain.f
-F ../rtl/mirror.f
../rtl/gdv_top.sv
