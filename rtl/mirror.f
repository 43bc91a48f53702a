gdv_mirror_pkg.sv
gdv_mirror_hazard.sv
gdv_mirror_fork.sv
gdv_mirror_ring.sv
gdv_mirror_join.sv
gdv_mirror_regs.sv
gdv_mirror.sv
