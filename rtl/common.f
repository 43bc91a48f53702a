gdv_pkg.sv
gdv_reset_sync.sv
gdv_fifo.sv
gdv_rr_arb.sv
gdv_sched_queue.sv
gdv_apb_access.sv
gdv_ram_1r1w.sv
gdv_ram_sp.sv
