gdv_host_ingress.sv
