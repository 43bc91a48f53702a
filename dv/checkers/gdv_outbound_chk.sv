module gdv_outbound_chk
  import gdv_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [ NUM_HOSTS-1:0]                  host_link_up,
    input logic                                   fw_awready,
    input logic                                   fw_wready,
    input logic                                   fw_arready,
    input logic                                   fw_bvalid,
    input logic                                   fw_bready,
    input logic [   FW_ID_W-1:0]                  fw_bid,
    input logic [AXI_RESP_W-1:0]                  fw_bresp,
    input logic                                   fw_rvalid,
    input logic                                   fw_rready,
    input logic [   FW_ID_W-1:0]                  fw_rid,
    input logic [ FW_DATA_W-1:0]                  fw_rdata,
    input logic [AXI_RESP_W-1:0]                  fw_rresp,
    input logic                                   fw_rlast,
    input logic [ NUM_HOSTS-1:0]                  hout_awvalid,
    input logic [ NUM_HOSTS-1:0]                  hout_awready,
    input logic [ NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_awid,
    input logic [ NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hout_awaddr,
    input logic [ NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hout_awlen,
    input logic [ NUM_HOSTS-1:0]                  hout_wvalid,
    input logic [ NUM_HOSTS-1:0]                  hout_wready,
    input logic [ NUM_HOSTS-1:0][HOST_DATA_W-1:0] hout_wdata,
    input logic [ NUM_HOSTS-1:0][HOST_STRB_W-1:0] hout_wstrb,
    input logic [ NUM_HOSTS-1:0]                  hout_wlast,
    input logic [ NUM_HOSTS-1:0]                  hout_bready,
    input logic [ NUM_HOSTS-1:0]                  hout_arvalid,
    input logic [ NUM_HOSTS-1:0]                  hout_arready,
    input logic [ NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_arid,
    input logic [ NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hout_araddr,
    input logic [ NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hout_arlen,
    input logic [ NUM_HOSTS-1:0]                  hout_rready,
    input logic [ NUM_HOSTS-1:0]                  outbound_flush_rec_ready,
    input logic [ NUM_HOSTS-1:0]                  outbound_regs_msg_ready,
    input logic [ NUM_HOSTS-1:0]                  outbound_regs_pba_set_valid
);

  // nothing valid or ready in reset
  assert property (@(posedge clk) !rst_n |-> !fw_awready && !fw_wready && !fw_arready && !fw_bvalid
                                          && !fw_rvalid && (hout_awvalid == '0)
                                          && (hout_wvalid == '0) && (hout_arvalid == '0)
                                          && (hout_bready == '0) && (hout_rready == '0)
                                          && (outbound_flush_rec_ready == '0)
                                          && (outbound_regs_msg_ready == '0)
                                          && (outbound_regs_pba_set_valid == '0));

  // firmware b and r held with stable payload
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_bvalid && !fw_bready |=> fw_bvalid && $stable(
      fw_bid
  ) && $stable(
      fw_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_rvalid && !fw_rready |=> fw_rvalid && $stable(
      fw_rid
  ) && $stable(
      fw_rdata
  ) && $stable(
      fw_rresp
  ) && $stable(
      fw_rlast
  ));

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    // host aw, w and ar held with stable payload
    assert property (@(posedge clk) disable iff (!rst_n)
        hout_awvalid[h] && !hout_awready[h]
        |=> hout_awvalid[h] && $stable(
        hout_awid[h]
    ) && $stable(
        hout_awaddr[h]
    ) && $stable(
        hout_awlen[h]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        hout_wvalid[h] && !hout_wready[h]
        |=> hout_wvalid[h] && $stable(
        hout_wdata[h]
    ) && $stable(
        hout_wstrb[h]
    ) && $stable(
        hout_wlast[h]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        hout_arvalid[h] && !hout_arready[h]
        |=> hout_arvalid[h] && $stable(
        hout_arid[h]
    ) && $stable(
        hout_araddr[h]
    ) && $stable(
        hout_arlen[h]
    ));

    // a new firmware burst is presented only after a cycle with the link up, so the fall cycle is the last
    assert property (@(posedge clk) disable iff (!rst_n)
        hout_awvalid[h] && !hout_awid[h][HOST_M_ID_W-1] && (!$past(hout_awvalid[h]) || $past(hout_awready[h]))
        |-> $past(host_link_up[h]));
    assert property (@(posedge clk) disable iff (!rst_n)
        hout_arvalid[h] && (!$past(hout_arvalid[h]) || $past(hout_arready[h])) |-> $past(host_link_up[h]));

    // records and messages are single beats, and reads never use their ids
    assert property (@(posedge clk) disable iff (!rst_n)
        hout_awvalid[h] && hout_awid[h][HOST_M_ID_W-1] |-> hout_awlen[h] == '0);
    assert property (@(posedge clk) disable iff (!rst_n)
        hout_arvalid[h] |-> !hout_arid[h][HOST_M_ID_W-1]);
  end

endmodule

bind gdv_outbound gdv_outbound_chk u_chk (.*);
