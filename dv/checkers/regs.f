gdv_regs_chk.sv
gdv_regs_host_chk.sv
gdv_regs_apb_chk.sv
gdv_apb_access_chk.sv
