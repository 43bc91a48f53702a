gdv_outbound_chk.sv
gdv_outbound_port_chk.sv
gdv_outbound_lookup_chk.sv
