module gdv_apb_access_chk #(
    parameter int unsigned ADDR_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              apb_psel,
    input logic              apb_pwrite,
    input logic [ADDR_W-1:0] apb_paddr,
    input logic              ready_q,
    input logic              apb_pready
);

  // writes use the decode taken in the setup phase
  assert property (@(posedge clk) disable iff (!rst_n) ready_q && apb_psel |-> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ));

  // a read completes after exactly one wait state
  assert property (@(posedge clk) disable iff (!rst_n) ready_q && apb_psel && !apb_pready |=> apb_pready);

endmodule

bind gdv_apb_access gdv_apb_access_chk #(.ADDR_W(ADDR_W)) u_chk (.*);
