tb_gdv_mem_sched.sv
