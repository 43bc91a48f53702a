tb_gdv_mirror_regs.sv
