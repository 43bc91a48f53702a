gdv_wbuf_arb.sv
gdv_drr.sv
gdv_wbuf.sv
gdv_mem_sched.sv
