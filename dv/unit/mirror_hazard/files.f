tb_gdv_mirror_hazard.sv
