gdv_regs_host.sv
gdv_regs_apb.sv
gdv_regs.sv
