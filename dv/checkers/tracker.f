gdv_wr_tracker_chk.sv
gdv_line_table_chk.sv
gdv_epoch_table_chk.sv
gdv_held_reads_chk.sv
gdv_trk_pool_chk.sv
gdv_wr_order_chk.sv
