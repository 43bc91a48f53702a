tb_gdv_mirror_join.sv
