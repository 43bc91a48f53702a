// units of the mirroring engine
gdv_mirror_hazard_chk.sv
gdv_mirror_fork_chk.sv
gdv_mirror_ring_chk.sv
gdv_mirror_join_chk.sv
gdv_mirror_regs_chk.sv
// cover points of the test plan
gdv_mirror_cover.sv
// top of the mirroring engine
gdv_mirror_chk.sv
