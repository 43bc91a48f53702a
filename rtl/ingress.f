gdv_ingress_pkg.sv
gdv_ingress_accept.sv
gdv_ingress_lookup.sv
gdv_ingress_stream.sv
gdv_ingress_wpath.sv
gdv_ingress_fault_queue.sv
gdv_ingress_win_busy.sv
gdv_host_ingress.sv
