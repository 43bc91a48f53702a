gdv_drr_chk.sv
gdv_mem_sched_chk.sv
gdv_wbuf_chk.sv
