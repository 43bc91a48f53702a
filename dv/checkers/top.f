gdv_top_chk.sv
