gdv_flush_chk.sv
