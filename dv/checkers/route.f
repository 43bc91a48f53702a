gdv_resp_route_chk.sv
gdv_rd_order_chk.sv
gdv_rd_return_chk.sv
