// units of the mirroring engine
gdv_mirror_hazard_chk.sv
gdv_mirror_fork_chk.sv
gdv_mirror_regs_chk.sv
// top of the mirroring engine
gdv_mirror_chk.sv
