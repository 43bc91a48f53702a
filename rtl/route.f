gdv_route_pkg.sv
gdv_rd_buffer.sv
gdv_rd_order.sv
gdv_rd_return.sv
gdv_resp_route.sv
