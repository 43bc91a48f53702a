gdv_resp_route.sv
