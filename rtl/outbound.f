gdv_outbound_pkg.sv
gdv_outbound_lookup.sv
gdv_outbound_port.sv
gdv_outbound_fw.sv
gdv_outbound.sv
