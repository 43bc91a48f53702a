../gdv_case_pkg.sv
tb_gdv_flush.sv
