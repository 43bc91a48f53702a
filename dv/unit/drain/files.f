tb_gdv_drain.sv
