gdv_outbound.sv
