gdv_mem_sched.sv
