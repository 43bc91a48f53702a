../gdv_case_pkg.sv
tb_gdv_wr_tracker.sv
