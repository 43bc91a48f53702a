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
    output logic                        drain_bridge_quiesce_req,
    input  logic                        bridge_drain_quiesce_ack,
    output logic          [ HOST_W-1:0] drain_bridge_status_host,
    output logic          [GROUP_W-1:0] drain_bridge_status_group,
    input  drain_status_t               bridge_drain_status,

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

  logic                                             rst_sync_n;

  // trigger
  logic                                             trigger_pf_request;
  logic                                             trigger_regs_warn_sync;
  logic                                             trigger_regs_warn_filtered;
  logic                                             trigger_regs_glitch;
  logic                                             trigger_regs_pf_ignored;
  logic          [              DRAIN_GLITCH_W-1:0] trigger_regs_glitch_count;

  // registers
  logic          [              DRAIN_FILTER_W-1:0] regs_trigger_filter;
  logic                                             regs_trigger_pf_enable;
  drain_cfg_t                                       regs_seq_cfg;
  logic                                             regs_seq_start;
  logic                                             regs_seq_release;

  // sequence
  logic                                             seq_log_gather;
  logic                                             seq_log_open;
  logic                                             seq_log_enable;
  logic          [MEM_ADDR_W-1:DRAIN_LOG_ALIGN_LSB] seq_log_addr;
  drain_header_t                                    seq_log_header;
  drain_state_e                                     seq_regs_state;
  drain_cause_t                                     seq_regs_cause;
  logic                                             seq_regs_clean;
  logic          [               DRAIN_COUNT_W-1:0] seq_regs_count;
  logic          [                DRAIN_TIME_W-1:0] seq_regs_ack_time;
  logic          [                DRAIN_TIME_W-1:0] seq_regs_done_time;
  logic          [                DRAIN_EVENTS-1:0] seq_regs_event;

  // log
  logic                                             log_seq_gather_last;
  logic                                             log_seq_protected;
  logic                                             log_seq_b_valid;
  logic                                             log_seq_b_error;

  gdv_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  gdv_drain_trigger u_trigger (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .pwr_fail_n                (pwr_fail_n),
      .regs_trigger_filter       (regs_trigger_filter),
      .regs_trigger_pf_enable    (regs_trigger_pf_enable),
      .trigger_pf_request        (trigger_pf_request),
      .trigger_regs_warn_sync    (trigger_regs_warn_sync),
      .trigger_regs_warn_filtered(trigger_regs_warn_filtered),
      .trigger_regs_glitch       (trigger_regs_glitch),
      .trigger_regs_pf_ignored   (trigger_regs_pf_ignored),
      .trigger_regs_glitch_count (trigger_regs_glitch_count)
  );

  gdv_drain_seq u_seq (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .trigger_pf_request      (trigger_pf_request),
      .regs_seq_start          (regs_seq_start),
      .regs_seq_release        (regs_seq_release),
      .regs_seq_cfg            (regs_seq_cfg),
      .drain_bridge_quiesce_req(drain_bridge_quiesce_req),
      .bridge_drain_quiesce_ack(bridge_drain_quiesce_ack),
      .log_seq_gather_last     (log_seq_gather_last),
      .log_seq_protected       (log_seq_protected),
      .log_seq_b_valid         (log_seq_b_valid),
      .log_seq_b_error         (log_seq_b_error),
      .seq_log_gather          (seq_log_gather),
      .seq_log_open            (seq_log_open),
      .seq_log_enable          (seq_log_enable),
      .seq_log_addr            (seq_log_addr),
      .seq_log_header          (seq_log_header),
      .seq_regs_state          (seq_regs_state),
      .seq_regs_cause          (seq_regs_cause),
      .seq_regs_clean          (seq_regs_clean),
      .seq_regs_count          (seq_regs_count),
      .seq_regs_ack_time       (seq_regs_ack_time),
      .seq_regs_done_time      (seq_regs_done_time),
      .seq_regs_event          (seq_regs_event),
      .drain_done              (drain_done),
      .drain_ok                (drain_ok)
  );

  gdv_drain_log u_log (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .seq_log_gather           (seq_log_gather),
      .seq_log_open             (seq_log_open),
      .seq_log_enable           (seq_log_enable),
      .seq_log_addr             (seq_log_addr),
      .seq_log_header           (seq_log_header),
      .log_seq_gather_last      (log_seq_gather_last),
      .log_seq_protected        (log_seq_protected),
      .log_seq_b_valid          (log_seq_b_valid),
      .log_seq_b_error          (log_seq_b_error),
      .drain_bridge_status_host (drain_bridge_status_host),
      .drain_bridge_status_group(drain_bridge_status_group),
      .bridge_drain_status      (bridge_drain_status),
      .log_awvalid              (log_awvalid),
      .log_awready              (log_awready),
      .log_awid                 (log_awid),
      .log_awaddr               (log_awaddr),
      .log_awlen                (log_awlen),
      .log_awsize               (log_awsize),
      .log_awburst              (log_awburst),
      .log_awuser               (log_awuser),
      .log_wvalid               (log_wvalid),
      .log_wready               (log_wready),
      .log_wdata                (log_wdata),
      .log_wstrb                (log_wstrb),
      .log_wlast                (log_wlast),
      .log_bvalid               (log_bvalid),
      .log_bready               (log_bready),
      .log_bid                  (log_bid),
      .log_bresp                (log_bresp)
  );

  gdv_drain_regs u_regs (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .apb_psel                  (apb_psel),
      .apb_penable               (apb_penable),
      .apb_pwrite                (apb_pwrite),
      .apb_paddr                 (apb_paddr),
      .apb_pwdata                (apb_pwdata),
      .apb_pstrb                 (apb_pstrb),
      .apb_pready                (apb_pready),
      .apb_prdata                (apb_prdata),
      .apb_pslverr               (apb_pslverr),
      .seq_regs_state            (seq_regs_state),
      .seq_regs_cause            (seq_regs_cause),
      .seq_regs_clean            (seq_regs_clean),
      .seq_regs_count            (seq_regs_count),
      .seq_regs_ack_time         (seq_regs_ack_time),
      .seq_regs_done_time        (seq_regs_done_time),
      .seq_regs_event            (seq_regs_event),
      .drain_bridge_quiesce_req  (drain_bridge_quiesce_req),
      .bridge_drain_quiesce_ack  (bridge_drain_quiesce_ack),
      .drain_done                (drain_done),
      .drain_ok                  (drain_ok),
      .trigger_pf_request        (trigger_pf_request),
      .trigger_regs_warn_sync    (trigger_regs_warn_sync),
      .trigger_regs_warn_filtered(trigger_regs_warn_filtered),
      .trigger_regs_glitch       (trigger_regs_glitch),
      .trigger_regs_pf_ignored   (trigger_regs_pf_ignored),
      .trigger_regs_glitch_count (trigger_regs_glitch_count),
      .regs_trigger_filter       (regs_trigger_filter),
      .regs_trigger_pf_enable    (regs_trigger_pf_enable),
      .regs_seq_cfg              (regs_seq_cfg),
      .regs_seq_start            (regs_seq_start),
      .regs_seq_release          (regs_seq_release),
      .drain_irq                 (drain_irq)
  );

  // pprot carries no meaning for this block
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot;

endmodule
