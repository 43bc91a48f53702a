gdv_host_ingress_chk.sv
