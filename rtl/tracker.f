gdv_wr_tracker.sv
