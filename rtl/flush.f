gdv_flush.sv
