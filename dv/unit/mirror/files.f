tb_gdv_mirror.sv
