gdv_flush_ring.sv
gdv_flush_batch.sv
gdv_flush.sv
