gdv_drain_chk.sv
