gdv_tracker_pkg.sv
gdv_line_table.sv
gdv_epoch_table.sv
gdv_trk_pool.sv
gdv_held_reads.sv
gdv_wr_order.sv
gdv_wr_tracker.sv
