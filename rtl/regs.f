gdv_regs.sv
