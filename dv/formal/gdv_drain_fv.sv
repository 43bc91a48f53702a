module gdv_drain_fv
  import gdv_pkg::*;
  import gdv_drain_pkg::*;
(
    input logic                        clk,
    input logic                        pwr_fail_n,
    input logic                        apb_psel,
    input logic                        apb_penable,
    input logic                        apb_pwrite,
    input logic [DRAIN_APB_ADDR_W-1:0] apb_paddr,
    input logic [      APB_DATA_W-1:0] apb_pwdata,
    input logic [    APB_DATA_W/8-1:0] apb_pstrb,
    input logic                        bridge_drain_quiesce_ack,
    input drain_status_t               bridge_drain_status,
    input logic                        log_awready,
    input logic                        log_wready,
    input logic                        log_bvalid,
    input logic [  DRAIN_AXI_ID_W-1:0] log_bid,
    input logic [      AXI_RESP_W-1:0] log_bresp
);

  // reset in the first cycle only
  logic rst_n;
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  /* verilator lint_off PINCONNECTEMPTY */
  gdv_drain u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pwr_fail_n               (pwr_fail_n),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                ('0),
      .apb_pready               (),
      .apb_prdata               (),
      .apb_pslverr              (),
      .drain_bridge_quiesce_req (),
      .bridge_drain_quiesce_ack (bridge_drain_quiesce_ack),
      .drain_bridge_status_host (),
      .drain_bridge_status_group(),
      .bridge_drain_status      (bridge_drain_status),
      .log_awvalid              (),
      .log_awready              (log_awready),
      .log_awid                 (),
      .log_awaddr               (),
      .log_awlen                (),
      .log_awsize               (),
      .log_awburst              (),
      .log_awuser               (),
      .log_wvalid               (),
      .log_wready               (log_wready),
      .log_wdata                (),
      .log_wstrb                (),
      .log_wlast                (),
      .log_bvalid               (log_bvalid),
      .log_bready               (),
      .log_bid                  (log_bid),
      .log_bresp                (log_bresp),
      .drain_done               (),
      .drain_ok                 (),
      .drain_irq                ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
