gdv_flush_chk.sv
gdv_flush_batch_chk.sv
