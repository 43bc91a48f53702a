gdv_drain_pkg.sv
gdv_sync.sv
gdv_drain_trigger.sv
gdv_drain_seq.sv
gdv_drain_log.sv
gdv_drain_regs.sv
gdv_drain.sv
