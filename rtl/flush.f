gdv_flush_ring.sv
gdv_flush_batch.sv
gdv_flush_mark.sv
gdv_flush.sv
