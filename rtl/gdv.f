rtl/gdv_pkg.sv
rtl/gdv_reset_sync.sv
rtl/gdv_fifo.sv
rtl/gdv_rr_arb.sv
rtl/gdv_ram_1r1w.sv
rtl/gdv_ram_sp.sv
rtl/gdv_host_ingress.sv
rtl/gdv_wr_tracker.sv
rtl/gdv_flush.sv
rtl/gdv_mem_sched.sv
rtl/gdv_resp_route.sv
rtl/gdv_regs.sv
rtl/gdv_outbound.sv
rtl/gdv_top.sv
