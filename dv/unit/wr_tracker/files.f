tb_gdv_wr_tracker.sv
