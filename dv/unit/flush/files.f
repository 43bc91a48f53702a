tb_gdv_flush.sv
