module gdv_drain
  import gdv_pkg::*;
  import gdv_drain_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // power supply warning, asynchronous
    input logic pwr_fail_n,

    // apb slave
    input  logic                        apb_psel,
    input  logic                        apb_penable,
    input  logic                        apb_pwrite,
    input  logic [DRAIN_APB_ADDR_W-1:0] apb_paddr,
    input  logic [      APB_DATA_W-1:0] apb_pwdata,
    input  logic [    APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [      APB_PROT_W-1:0] apb_pprot,
    output logic                        apb_pready,
    output logic [      APB_DATA_W-1:0] apb_prdata,
    output logic                        apb_pslverr,

    // bridge quiesce and status
    output logic                drain_bridge_quiesce_req,
    input  logic                bridge_drain_quiesce_ack,
    output logic [  HOST_W-1:0] drain_bridge_status_host,
    output logic [ GROUP_W-1:0] drain_bridge_status_group,
    input  drain_status_t       bridge_drain_status,

    // log axi write master
    output logic                      log_awvalid,
    input  logic                      log_awready,
    output logic [DRAIN_AXI_ID_W-1:0] log_awid,
    output logic [    MEM_ADDR_W-1:0] log_awaddr,
    output logic [     AXI_LEN_W-1:0] log_awlen,
    output logic [    AXI_SIZE_W-1:0] log_awsize,
    output logic [   AXI_BURST_W-1:0] log_awburst,
    output logic                      log_awuser,
    output logic                      log_wvalid,
    input  logic                      log_wready,
    output logic [    MEM_DATA_W-1:0] log_wdata,
    output logic [    MEM_STRB_W-1:0] log_wstrb,
    output logic                      log_wlast,
    input  logic                      log_bvalid,
    output logic                      log_bready,
    input  logic [DRAIN_AXI_ID_W-1:0] log_bid,
    input  logic [    AXI_RESP_W-1:0] log_bresp,

    // power controller and firmware
    output logic drain_done,
    output logic drain_ok,
    output logic drain_irq
);

endmodule
