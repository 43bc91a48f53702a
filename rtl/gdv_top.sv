module gdv_top
  import gdv_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_HOSTS-1:0] host_link_up,

    // host inbound axi slaves
    input  logic [NUM_HOSTS-1:0]                  hin_awvalid,
    output logic [NUM_HOSTS-1:0]                  hin_awready,
    input  logic [NUM_HOSTS-1:0][  HOST_ID_W-1:0] hin_awid,
    input  logic [NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hin_awaddr,
    input  logic [NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hin_awlen,
    input  logic [NUM_HOSTS-1:0][ AXI_SIZE_W-1:0] hin_awsize,
    input  logic [NUM_HOSTS-1:0][AXI_BURST_W-1:0] hin_awburst,
    input  logic [NUM_HOSTS-1:0][HOST_USER_W-1:0] hin_awuser,
    input  logic [NUM_HOSTS-1:0]                  hin_wvalid,
    output logic [NUM_HOSTS-1:0]                  hin_wready,
    input  logic [NUM_HOSTS-1:0][HOST_DATA_W-1:0] hin_wdata,
    input  logic [NUM_HOSTS-1:0][HOST_STRB_W-1:0] hin_wstrb,
    input  logic [NUM_HOSTS-1:0]                  hin_wlast,
    output logic [NUM_HOSTS-1:0]                  hin_bvalid,
    input  logic [NUM_HOSTS-1:0]                  hin_bready,
    output logic [NUM_HOSTS-1:0][  HOST_ID_W-1:0] hin_bid,
    output logic [NUM_HOSTS-1:0][ AXI_RESP_W-1:0] hin_bresp,
    input  logic [NUM_HOSTS-1:0]                  hin_arvalid,
    output logic [NUM_HOSTS-1:0]                  hin_arready,
    input  logic [NUM_HOSTS-1:0][  HOST_ID_W-1:0] hin_arid,
    input  logic [NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hin_araddr,
    input  logic [NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hin_arlen,
    input  logic [NUM_HOSTS-1:0][ AXI_SIZE_W-1:0] hin_arsize,
    input  logic [NUM_HOSTS-1:0][AXI_BURST_W-1:0] hin_arburst,
    input  logic [NUM_HOSTS-1:0][HOST_USER_W-1:0] hin_aruser,
    output logic [NUM_HOSTS-1:0]                  hin_rvalid,
    input  logic [NUM_HOSTS-1:0]                  hin_rready,
    output logic [NUM_HOSTS-1:0][  HOST_ID_W-1:0] hin_rid,
    output logic [NUM_HOSTS-1:0][HOST_DATA_W-1:0] hin_rdata,
    output logic [NUM_HOSTS-1:0][ AXI_RESP_W-1:0] hin_rresp,
    output logic [NUM_HOSTS-1:0]                  hin_rlast,

    // host outbound axi masters
    output logic [NUM_HOSTS-1:0]                  hout_awvalid,
    input  logic [NUM_HOSTS-1:0]                  hout_awready,
    output logic [NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_awid,
    output logic [NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hout_awaddr,
    output logic [NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hout_awlen,
    output logic [NUM_HOSTS-1:0][ AXI_SIZE_W-1:0] hout_awsize,
    output logic [NUM_HOSTS-1:0][AXI_BURST_W-1:0] hout_awburst,
    output logic [NUM_HOSTS-1:0]                  hout_wvalid,
    input  logic [NUM_HOSTS-1:0]                  hout_wready,
    output logic [NUM_HOSTS-1:0][HOST_DATA_W-1:0] hout_wdata,
    output logic [NUM_HOSTS-1:0][HOST_STRB_W-1:0] hout_wstrb,
    output logic [NUM_HOSTS-1:0]                  hout_wlast,
    input  logic [NUM_HOSTS-1:0]                  hout_bvalid,
    output logic [NUM_HOSTS-1:0]                  hout_bready,
    input  logic [NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_bid,
    input  logic [NUM_HOSTS-1:0][ AXI_RESP_W-1:0] hout_bresp,
    output logic [NUM_HOSTS-1:0]                  hout_arvalid,
    input  logic [NUM_HOSTS-1:0]                  hout_arready,
    output logic [NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_arid,
    output logic [NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hout_araddr,
    output logic [NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hout_arlen,
    output logic [NUM_HOSTS-1:0][ AXI_SIZE_W-1:0] hout_arsize,
    output logic [NUM_HOSTS-1:0][AXI_BURST_W-1:0] hout_arburst,
    input  logic [NUM_HOSTS-1:0]                  hout_rvalid,
    output logic [NUM_HOSTS-1:0]                  hout_rready,
    input  logic [NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_rid,
    input  logic [NUM_HOSTS-1:0][HOST_DATA_W-1:0] hout_rdata,
    input  logic [NUM_HOSTS-1:0][ AXI_RESP_W-1:0] hout_rresp,
    input  logic [NUM_HOSTS-1:0]                  hout_rlast,

    // memory axi master
    output logic                   mem_awvalid,
    input  logic                   mem_awready,
    output logic [   MEM_ID_W-1:0] mem_awid,
    output logic [ MEM_ADDR_W-1:0] mem_awaddr,
    output logic [  AXI_LEN_W-1:0] mem_awlen,
    output logic [ AXI_SIZE_W-1:0] mem_awsize,
    output logic [AXI_BURST_W-1:0] mem_awburst,
    output logic                   mem_awuser,
    output logic                   mem_wvalid,
    input  logic                   mem_wready,
    output logic [ MEM_DATA_W-1:0] mem_wdata,
    output logic [ MEM_STRB_W-1:0] mem_wstrb,
    output logic                   mem_wlast,
    input  logic                   mem_bvalid,
    output logic                   mem_bready,
    input  logic [   MEM_ID_W-1:0] mem_bid,
    input  logic [ AXI_RESP_W-1:0] mem_bresp,
    output logic                   mem_arvalid,
    input  logic                   mem_arready,
    output logic [   MEM_ID_W-1:0] mem_arid,
    output logic [ MEM_ADDR_W-1:0] mem_araddr,
    output logic [  AXI_LEN_W-1:0] mem_arlen,
    output logic [ AXI_SIZE_W-1:0] mem_arsize,
    output logic [AXI_BURST_W-1:0] mem_arburst,
    input  logic                   mem_rvalid,
    output logic                   mem_rready,
    input  logic [   MEM_ID_W-1:0] mem_rid,
    input  logic [ MEM_DATA_W-1:0] mem_rdata,
    input  logic [ AXI_RESP_W-1:0] mem_rresp,
    input  logic                   mem_rlast,

    // firmware axi slave
    input  logic                   fw_awvalid,
    output logic                   fw_awready,
    input  logic [    FW_ID_W-1:0] fw_awid,
    input  logic [  FW_ADDR_W-1:0] fw_awaddr,
    input  logic [  AXI_LEN_W-1:0] fw_awlen,
    input  logic [ AXI_SIZE_W-1:0] fw_awsize,
    input  logic [AXI_BURST_W-1:0] fw_awburst,
    input  logic                   fw_wvalid,
    output logic                   fw_wready,
    input  logic [  FW_DATA_W-1:0] fw_wdata,
    input  logic [  FW_STRB_W-1:0] fw_wstrb,
    input  logic                   fw_wlast,
    output logic                   fw_bvalid,
    input  logic                   fw_bready,
    output logic [    FW_ID_W-1:0] fw_bid,
    output logic [ AXI_RESP_W-1:0] fw_bresp,
    input  logic                   fw_arvalid,
    output logic                   fw_arready,
    input  logic [    FW_ID_W-1:0] fw_arid,
    input  logic [  FW_ADDR_W-1:0] fw_araddr,
    input  logic [  AXI_LEN_W-1:0] fw_arlen,
    input  logic [ AXI_SIZE_W-1:0] fw_arsize,
    input  logic [AXI_BURST_W-1:0] fw_arburst,
    output logic                   fw_rvalid,
    input  logic                   fw_rready,
    output logic [    FW_ID_W-1:0] fw_rid,
    output logic [  FW_DATA_W-1:0] fw_rdata,
    output logic [ AXI_RESP_W-1:0] fw_rresp,
    output logic                   fw_rlast,

    // apb management port
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [  APB_PROT_W-1:0] apb_pprot,
    output logic                    apb_pready,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pslverr,

    // drain sequencer quiesce and status
    input  logic                        drain_bridge_quiesce_req,
    output logic                        bridge_drain_quiesce_ack,
    input  logic          [ HOST_W-1:0] drain_bridge_status_host,
    input  logic          [GROUP_W-1:0] drain_bridge_status_group,
    output drain_status_t               bridge_drain_status
);

  logic                                                               rst_sync_n;

  // ingress to ordering point, w buffer and read order
  logic          [NUM_HOSTS-1:0]                                      ingress_tracker_seg_valid;
  seg_t          [NUM_HOSTS-1:0]                                      ingress_tracker_seg;
  logic          [NUM_HOSTS-1:0]                                      tracker_ingress_seg_ready;
  logic          [NUM_HOSTS-1:0]                                      ingress_sched_row_valid;
  wrow_t         [NUM_HOSTS-1:0]                                      ingress_sched_row;
  logic          [NUM_HOSTS-1:0]                                      sched_ingress_row_ready;
  logic          [NUM_HOSTS-1:0]                                      ingress_route_rd_alloc_valid;
  rd_alloc_t     [NUM_HOSTS-1:0]                                      ingress_route_rd_alloc;
  logic          [NUM_HOSTS-1:0]                                      route_ingress_rd_credit;
  logic          [NUM_HOSTS-1:0][      RD_SLOT_W-1:0]                 route_ingress_rd_credit_slot;

  // window busy accounting
  logic          [NUM_HOSTS-1:0]                                      tracker_ingress_win_dec_valid;
  logic          [NUM_HOSTS-1:0][          WIN_W-1:0]                 tracker_ingress_win_dec_window;
  logic          [NUM_HOSTS-1:0]                                      route_ingress_win_dec_valid;
  logic          [NUM_HOSTS-1:0][          WIN_W-1:0]                 route_ingress_win_dec_window;

  // window configuration and fault queues
  win_cfg_t      [NUM_HOSTS-1:0][    NUM_WINDOWS-1:0]                 regs_ingress_win_cfg;
  logic          [NUM_HOSTS-1:0][    NUM_WINDOWS-1:0]                 ingress_regs_win_busy;
  fault_rec_t    [NUM_HOSTS-1:0]                                      ingress_regs_fault_head;
  logic          [NUM_HOSTS-1:0][  FAULT_COUNT_W-1:0]                 ingress_regs_fault_count;
  logic          [NUM_HOSTS-1:0]                                      ingress_regs_fault_push;
  logic          [NUM_HOSTS-1:0]                                      ingress_regs_fault_drop;
  logic          [NUM_HOSTS-1:0]                                      regs_ingress_fault_pop;

  // ordering point to scheduler
  logic                                                               tracker_sched_aw_valid;
  aw_seg_t                                                            tracker_sched_aw;
  logic          [NUM_HOSTS-1:0]                                      sched_tracker_aw_afull;
  logic                                                               tracker_sched_ar_valid;
  ar_seg_t                                                            tracker_sched_ar;
  logic          [NUM_HOSTS-1:0]                                      sched_tracker_ar_afull;
  logic                                                               sched_tracker_drop_valid;
  logic          [ WR_TRK_W-1:0]                                      sched_tracker_drop_tracker;
  logic          [NUM_HOSTS-1:0]                                      tracker_sched_drop_retire;

  // responses to the ordering point
  logic                                                               route_tracker_b_valid;
  mem_b_t                                                             route_tracker_b;
  logic                                                               tracker_route_rd_alloc_valid;
  rd_trk_alloc_t                                                      tracker_route_rd_alloc;
  logic          [NUM_HOSTS-1:0]                                      route_tracker_rd_free_valid;
  logic          [NUM_HOSTS-1:0][       RD_TRK_W-1:0]                 route_tracker_rd_free_tracker;

  // ordering point to flush
  logic                                                               tracker_flush_op_valid;
  flush_op_t                                                          tracker_flush_op;
  logic          [NUM_HOSTS-1:0][     NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy;
  logic          [NUM_HOSTS-1:0][     NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err;
  logic          [NUM_HOSTS-1:0][     NUM_GROUPS-1:0]                 tracker_flush_grp_err_set;
  logic          [NUM_HOSTS-1:0][     NUM_GROUPS-1:0]                 flush_tracker_epoch_free;

  // ordering point to registers
  logic                                                               tracker_regs_op_valid;
  reg_op_t                                                            tracker_regs_op;
  logic          [NUM_HOSTS-1:0]                                      regs_tracker_op_afull;
  logic          [NUM_HOSTS-1:0][       WR_SEQ_W-1:0]                 tracker_regs_retire_seq;
  logic          [NUM_HOSTS-1:0]                                      tracker_regs_mem_err;
  logic          [NUM_HOSTS-1:0]                                      tracker_regs_err_count;

  // single-beat read responses
  logic          [NUM_HOSTS-1:0]                                      regs_route_rsp_valid;
  reg_rsp_t      [NUM_HOSTS-1:0]                                      regs_route_rsp;
  logic          [NUM_HOSTS-1:0]                                      flush_route_rsp_valid;
  reg_rsp_t      [NUM_HOSTS-1:0]                                      flush_route_rsp;

  // flush state, records and messages
  grp_state_t    [NUM_HOSTS-1:0][     NUM_GROUPS-1:0]                 flush_regs_grp_state;
  logic          [NUM_HOSTS-1:0]                                      flush_outbound_rec_valid;
  record_req_t   [NUM_HOSTS-1:0]                                      flush_outbound_rec;
  logic          [NUM_HOSTS-1:0]                                      outbound_flush_rec_ready;
  logic          [NUM_HOSTS-1:0]                                      regs_outbound_msg_valid;
  logic          [NUM_HOSTS-1:0][       VECTOR_W-1:0]                 regs_outbound_msg_vector;
  logic          [NUM_HOSTS-1:0]                                      outbound_regs_msg_ready;
  logic          [NUM_HOSTS-1:0][       VECTOR_W-1:0]                 outbound_regs_msix_vector;
  msix_entry_t   [NUM_HOSTS-1:0]                                      regs_outbound_msix;
  logic          [NUM_HOSTS-1:0]                                      outbound_regs_pba_set_valid;
  logic          [NUM_HOSTS-1:0][       VECTOR_W-1:0]                 outbound_regs_pba_set_vector;

  // outbound windows and scheduler weights
  out_win_cfg_t  [NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0]                 regs_outbound_win_cfg;
  logic          [NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0]                 outbound_regs_win_fault;
  logic                                                               outbound_regs_miss;
  logic          [FW_ADDR_W-1:0]                                      outbound_regs_miss_addr;
  logic          [NUM_HOSTS-1:0][   DRR_WEIGHT_W-1:0]                 regs_sched_weight;

  gdv_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // drain quiesce and status
  logic                                                quiesce_q;
  logic                                                quiesce_held_q;
  logic                                                quiesce_ack_q;
  logic                                                bridge_idle;
  logic          [NUM_HOSTS-1:0]                       ingress_drain_idle;
  logic          [NUM_HOSTS-1:0]                       ingress_flush_clear_mark;
  logic          [NUM_HOSTS-1:0][         GROUP_W-1:0] ingress_flush_clear_group;
  logic                                                tracker_drain_idle;
  logic          [NUM_HOSTS-1:0]                       tracker_drain_busy;
  logic          [NUM_HOSTS-1:0][HOST_TRK_COUNT_W-1:0] tracker_drain_trackers;
  logic                                                sched_drain_idle;
  logic                                                flush_drain_idle;
  logic          [NUM_HOSTS-1:0]                       flush_drain_busy;
  logic          [NUM_HOSTS-1:0][      NUM_GROUPS-1:0] flush_drain_last_err;
  logic          [NUM_HOSTS-1:0]                       regs_drain_busy;
  logic          [NUM_HOSTS-1:0]                       host_busy;
  logic          [   HOST_W-1:0]                       status_host_q;
  logic          [  GROUP_W-1:0]                       status_group_q;
  logic          [   HOST_W-1:0]                       status_busy_host_q;
  drain_status_t                                       status_sel;
  drain_status_t                                       status_sel_q;
  drain_status_t                                       status_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    gdv_host_ingress u_ingress (
        .clk                           (clk),
        .rst_n                         (rst_sync_n),
        .link_up                       (host_link_up[h]),
        .hin_awvalid                   (hin_awvalid[h]),
        .hin_awready                   (hin_awready[h]),
        .hin_awid                      (hin_awid[h]),
        .hin_awaddr                    (hin_awaddr[h]),
        .hin_awlen                     (hin_awlen[h]),
        .hin_awsize                    (hin_awsize[h]),
        .hin_awburst                   (hin_awburst[h]),
        .hin_awuser                    (hin_awuser[h]),
        .hin_wvalid                    (hin_wvalid[h]),
        .hin_wready                    (hin_wready[h]),
        .hin_wdata                     (hin_wdata[h]),
        .hin_wstrb                     (hin_wstrb[h]),
        .hin_wlast                     (hin_wlast[h]),
        .hin_bvalid                    (hin_bvalid[h]),
        .hin_bready                    (hin_bready[h]),
        .hin_bid                       (hin_bid[h]),
        .hin_bresp                     (hin_bresp[h]),
        .hin_arvalid                   (hin_arvalid[h]),
        .hin_arready                   (hin_arready[h]),
        .hin_arid                      (hin_arid[h]),
        .hin_araddr                    (hin_araddr[h]),
        .hin_arlen                     (hin_arlen[h]),
        .hin_arsize                    (hin_arsize[h]),
        .hin_arburst                   (hin_arburst[h]),
        .hin_aruser                    (hin_aruser[h]),
        .regs_ingress_win_cfg          (regs_ingress_win_cfg[h]),
        .ingress_regs_win_busy         (ingress_regs_win_busy[h]),
        .ingress_tracker_seg_valid     (ingress_tracker_seg_valid[h]),
        .ingress_tracker_seg           (ingress_tracker_seg[h]),
        .tracker_ingress_seg_ready     (tracker_ingress_seg_ready[h]),
        .ingress_sched_row_valid       (ingress_sched_row_valid[h]),
        .ingress_sched_row             (ingress_sched_row[h]),
        .sched_ingress_row_ready       (sched_ingress_row_ready[h]),
        .ingress_route_rd_alloc_valid  (ingress_route_rd_alloc_valid[h]),
        .ingress_route_rd_alloc        (ingress_route_rd_alloc[h]),
        .route_ingress_rd_credit       (route_ingress_rd_credit[h]),
        .route_ingress_rd_credit_slot  (route_ingress_rd_credit_slot[h]),
        .tracker_ingress_win_dec_valid (tracker_ingress_win_dec_valid[h]),
        .tracker_ingress_win_dec_window(tracker_ingress_win_dec_window[h]),
        .route_ingress_win_dec_valid   (route_ingress_win_dec_valid[h]),
        .route_ingress_win_dec_window  (route_ingress_win_dec_window[h]),
        .ingress_regs_fault_head       (ingress_regs_fault_head[h]),
        .ingress_regs_fault_count      (ingress_regs_fault_count[h]),
        .ingress_regs_fault_push       (ingress_regs_fault_push[h]),
        .ingress_regs_fault_drop       (ingress_regs_fault_drop[h]),
        .regs_ingress_fault_pop        (regs_ingress_fault_pop[h]),
        .ingress_flush_clear_mark      (ingress_flush_clear_mark[h]),
        .ingress_flush_clear_group     (ingress_flush_clear_group[h]),
        .drain_ingress_quiesce         (quiesce_q),
        .ingress_drain_idle            (ingress_drain_idle[h])
    );
  end

  gdv_wr_tracker u_tracker (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .host_link_up                  (host_link_up),
      .ingress_tracker_seg_valid     (ingress_tracker_seg_valid),
      .ingress_tracker_seg           (ingress_tracker_seg),
      .tracker_ingress_seg_ready     (tracker_ingress_seg_ready),
      .tracker_sched_aw_valid        (tracker_sched_aw_valid),
      .tracker_sched_aw              (tracker_sched_aw),
      .sched_tracker_aw_afull        (sched_tracker_aw_afull),
      .tracker_sched_ar_valid        (tracker_sched_ar_valid),
      .tracker_sched_ar              (tracker_sched_ar),
      .sched_tracker_ar_afull        (sched_tracker_ar_afull),
      .sched_tracker_drop_valid      (sched_tracker_drop_valid),
      .sched_tracker_drop_tracker    (sched_tracker_drop_tracker),
      .tracker_sched_drop_retire     (tracker_sched_drop_retire),
      .route_tracker_b_valid         (route_tracker_b_valid),
      .route_tracker_b               (route_tracker_b),
      .tracker_route_rd_alloc_valid  (tracker_route_rd_alloc_valid),
      .tracker_route_rd_alloc        (tracker_route_rd_alloc),
      .route_tracker_rd_free_valid   (route_tracker_rd_free_valid),
      .route_tracker_rd_free_tracker (route_tracker_rd_free_tracker),
      .tracker_ingress_win_dec_valid (tracker_ingress_win_dec_valid),
      .tracker_ingress_win_dec_window(tracker_ingress_win_dec_window),
      .tracker_flush_op_valid        (tracker_flush_op_valid),
      .tracker_flush_op              (tracker_flush_op),
      .tracker_flush_epoch_busy      (tracker_flush_epoch_busy),
      .tracker_flush_epoch_err       (tracker_flush_epoch_err),
      .tracker_flush_grp_err_set     (tracker_flush_grp_err_set),
      .flush_tracker_epoch_free      (flush_tracker_epoch_free),
      .tracker_regs_op_valid         (tracker_regs_op_valid),
      .tracker_regs_op               (tracker_regs_op),
      .regs_tracker_op_afull         (regs_tracker_op_afull),
      .tracker_regs_retire_seq       (tracker_regs_retire_seq),
      .tracker_regs_mem_err          (tracker_regs_mem_err),
      .tracker_regs_err_count        (tracker_regs_err_count),
      .tracker_drain_idle            (tracker_drain_idle),
      .tracker_drain_busy            (tracker_drain_busy),
      .tracker_drain_trackers        (tracker_drain_trackers)
  );

  gdv_flush u_flush (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .host_link_up             (host_link_up),
      .tracker_flush_op_valid   (tracker_flush_op_valid),
      .tracker_flush_op         (tracker_flush_op),
      .tracker_flush_epoch_busy (tracker_flush_epoch_busy),
      .tracker_flush_epoch_err  (tracker_flush_epoch_err),
      .tracker_flush_grp_err_set(tracker_flush_grp_err_set),
      .ingress_flush_clear_mark (ingress_flush_clear_mark),
      .ingress_flush_clear_group(ingress_flush_clear_group),
      .flush_tracker_epoch_free (flush_tracker_epoch_free),
      .flush_route_rsp_valid    (flush_route_rsp_valid),
      .flush_route_rsp          (flush_route_rsp),
      .flush_regs_grp_state     (flush_regs_grp_state),
      .flush_outbound_rec_valid (flush_outbound_rec_valid),
      .flush_outbound_rec       (flush_outbound_rec),
      .outbound_flush_rec_ready (outbound_flush_rec_ready),
      .flush_drain_idle         (flush_drain_idle),
      .flush_drain_busy         (flush_drain_busy),
      .flush_drain_last_err     (flush_drain_last_err)
  );

  gdv_mem_sched u_sched (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .ingress_sched_row_valid   (ingress_sched_row_valid),
      .ingress_sched_row         (ingress_sched_row),
      .sched_ingress_row_ready   (sched_ingress_row_ready),
      .tracker_sched_aw_valid    (tracker_sched_aw_valid),
      .tracker_sched_aw          (tracker_sched_aw),
      .sched_tracker_aw_afull    (sched_tracker_aw_afull),
      .tracker_sched_ar_valid    (tracker_sched_ar_valid),
      .tracker_sched_ar          (tracker_sched_ar),
      .sched_tracker_ar_afull    (sched_tracker_ar_afull),
      .sched_tracker_drop_valid  (sched_tracker_drop_valid),
      .sched_tracker_drop_tracker(sched_tracker_drop_tracker),
      .tracker_sched_drop_retire (tracker_sched_drop_retire),
      .regs_sched_weight         (regs_sched_weight),
      .mem_awvalid               (mem_awvalid),
      .mem_awready               (mem_awready),
      .mem_awid                  (mem_awid),
      .mem_awaddr                (mem_awaddr),
      .mem_awlen                 (mem_awlen),
      .mem_awsize                (mem_awsize),
      .mem_awburst               (mem_awburst),
      .mem_awuser                (mem_awuser),
      .mem_wvalid                (mem_wvalid),
      .mem_wready                (mem_wready),
      .mem_wdata                 (mem_wdata),
      .mem_wstrb                 (mem_wstrb),
      .mem_wlast                 (mem_wlast),
      .mem_arvalid               (mem_arvalid),
      .mem_arready               (mem_arready),
      .mem_arid                  (mem_arid),
      .mem_araddr                (mem_araddr),
      .mem_arlen                 (mem_arlen),
      .mem_arsize                (mem_arsize),
      .mem_arburst               (mem_arburst),
      .sched_drain_idle          (sched_drain_idle)
  );

  gdv_resp_route u_route (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .host_link_up                 (host_link_up),
      .mem_bvalid                   (mem_bvalid),
      .mem_bready                   (mem_bready),
      .mem_bid                      (mem_bid),
      .mem_bresp                    (mem_bresp),
      .mem_rvalid                   (mem_rvalid),
      .mem_rready                   (mem_rready),
      .mem_rid                      (mem_rid),
      .mem_rdata                    (mem_rdata),
      .mem_rresp                    (mem_rresp),
      .mem_rlast                    (mem_rlast),
      .route_tracker_b_valid        (route_tracker_b_valid),
      .route_tracker_b              (route_tracker_b),
      .ingress_route_rd_alloc_valid (ingress_route_rd_alloc_valid),
      .ingress_route_rd_alloc       (ingress_route_rd_alloc),
      .route_ingress_rd_credit      (route_ingress_rd_credit),
      .route_ingress_rd_credit_slot (route_ingress_rd_credit_slot),
      .tracker_route_rd_alloc_valid (tracker_route_rd_alloc_valid),
      .tracker_route_rd_alloc       (tracker_route_rd_alloc),
      .route_tracker_rd_free_valid  (route_tracker_rd_free_valid),
      .route_tracker_rd_free_tracker(route_tracker_rd_free_tracker),
      .route_ingress_win_dec_valid  (route_ingress_win_dec_valid),
      .route_ingress_win_dec_window (route_ingress_win_dec_window),
      .regs_route_rsp_valid         (regs_route_rsp_valid),
      .regs_route_rsp               (regs_route_rsp),
      .flush_route_rsp_valid        (flush_route_rsp_valid),
      .flush_route_rsp              (flush_route_rsp),
      .hin_rvalid                   (hin_rvalid),
      .hin_rready                   (hin_rready),
      .hin_rid                      (hin_rid),
      .hin_rdata                    (hin_rdata),
      .hin_rresp                    (hin_rresp),
      .hin_rlast                    (hin_rlast)
  );

  gdv_regs u_regs (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .host_link_up                (host_link_up),
      .apb_psel                    (apb_psel),
      .apb_penable                 (apb_penable),
      .apb_pwrite                  (apb_pwrite),
      .apb_paddr                   (apb_paddr),
      .apb_pwdata                  (apb_pwdata),
      .apb_pstrb                   (apb_pstrb),
      .apb_pprot                   (apb_pprot),
      .apb_pready                  (apb_pready),
      .apb_prdata                  (apb_prdata),
      .apb_pslverr                 (apb_pslverr),
      .tracker_regs_op_valid       (tracker_regs_op_valid),
      .tracker_regs_op             (tracker_regs_op),
      .regs_tracker_op_afull       (regs_tracker_op_afull),
      .tracker_regs_retire_seq     (tracker_regs_retire_seq),
      .tracker_regs_mem_err        (tracker_regs_mem_err),
      .tracker_regs_err_count      (tracker_regs_err_count),
      .regs_route_rsp_valid        (regs_route_rsp_valid),
      .regs_route_rsp              (regs_route_rsp),
      .regs_ingress_win_cfg        (regs_ingress_win_cfg),
      .ingress_regs_win_busy       (ingress_regs_win_busy),
      .ingress_regs_fault_head     (ingress_regs_fault_head),
      .ingress_regs_fault_count    (ingress_regs_fault_count),
      .ingress_regs_fault_push     (ingress_regs_fault_push),
      .ingress_regs_fault_drop     (ingress_regs_fault_drop),
      .regs_ingress_fault_pop      (regs_ingress_fault_pop),
      .flush_regs_grp_state        (flush_regs_grp_state),
      .regs_sched_weight           (regs_sched_weight),
      .regs_outbound_win_cfg       (regs_outbound_win_cfg),
      .outbound_regs_win_fault     (outbound_regs_win_fault),
      .outbound_regs_miss          (outbound_regs_miss),
      .outbound_regs_miss_addr     (outbound_regs_miss_addr),
      .regs_outbound_msg_valid     (regs_outbound_msg_valid),
      .regs_outbound_msg_vector    (regs_outbound_msg_vector),
      .outbound_regs_msg_ready     (outbound_regs_msg_ready),
      .outbound_regs_msix_vector   (outbound_regs_msix_vector),
      .regs_outbound_msix          (regs_outbound_msix),
      .outbound_regs_pba_set_valid (outbound_regs_pba_set_valid),
      .outbound_regs_pba_set_vector(outbound_regs_pba_set_vector),
      .regs_drain_busy             (regs_drain_busy)
  );

  gdv_outbound u_outbound (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .host_link_up                (host_link_up),
      .fw_awvalid                  (fw_awvalid),
      .fw_awready                  (fw_awready),
      .fw_awid                     (fw_awid),
      .fw_awaddr                   (fw_awaddr),
      .fw_awlen                    (fw_awlen),
      .fw_awsize                   (fw_awsize),
      .fw_awburst                  (fw_awburst),
      .fw_wvalid                   (fw_wvalid),
      .fw_wready                   (fw_wready),
      .fw_wdata                    (fw_wdata),
      .fw_wstrb                    (fw_wstrb),
      .fw_wlast                    (fw_wlast),
      .fw_bvalid                   (fw_bvalid),
      .fw_bready                   (fw_bready),
      .fw_bid                      (fw_bid),
      .fw_bresp                    (fw_bresp),
      .fw_arvalid                  (fw_arvalid),
      .fw_arready                  (fw_arready),
      .fw_arid                     (fw_arid),
      .fw_araddr                   (fw_araddr),
      .fw_arlen                    (fw_arlen),
      .fw_arsize                   (fw_arsize),
      .fw_arburst                  (fw_arburst),
      .fw_rvalid                   (fw_rvalid),
      .fw_rready                   (fw_rready),
      .fw_rid                      (fw_rid),
      .fw_rdata                    (fw_rdata),
      .fw_rresp                    (fw_rresp),
      .fw_rlast                    (fw_rlast),
      .hout_awvalid                (hout_awvalid),
      .hout_awready                (hout_awready),
      .hout_awid                   (hout_awid),
      .hout_awaddr                 (hout_awaddr),
      .hout_awlen                  (hout_awlen),
      .hout_awsize                 (hout_awsize),
      .hout_awburst                (hout_awburst),
      .hout_wvalid                 (hout_wvalid),
      .hout_wready                 (hout_wready),
      .hout_wdata                  (hout_wdata),
      .hout_wstrb                  (hout_wstrb),
      .hout_wlast                  (hout_wlast),
      .hout_bvalid                 (hout_bvalid),
      .hout_bready                 (hout_bready),
      .hout_bid                    (hout_bid),
      .hout_bresp                  (hout_bresp),
      .hout_arvalid                (hout_arvalid),
      .hout_arready                (hout_arready),
      .hout_arid                   (hout_arid),
      .hout_araddr                 (hout_araddr),
      .hout_arlen                  (hout_arlen),
      .hout_arsize                 (hout_arsize),
      .hout_arburst                (hout_arburst),
      .hout_rvalid                 (hout_rvalid),
      .hout_rready                 (hout_rready),
      .hout_rid                    (hout_rid),
      .hout_rdata                  (hout_rdata),
      .hout_rresp                  (hout_rresp),
      .hout_rlast                  (hout_rlast),
      .regs_outbound_win_cfg       (regs_outbound_win_cfg),
      .outbound_regs_win_fault     (outbound_regs_win_fault),
      .outbound_regs_miss          (outbound_regs_miss),
      .outbound_regs_miss_addr     (outbound_regs_miss_addr),
      .flush_outbound_rec_valid    (flush_outbound_rec_valid),
      .flush_outbound_rec          (flush_outbound_rec),
      .outbound_flush_rec_ready    (outbound_flush_rec_ready),
      .regs_outbound_msg_valid     (regs_outbound_msg_valid),
      .regs_outbound_msg_vector    (regs_outbound_msg_vector),
      .outbound_regs_msg_ready     (outbound_regs_msg_ready),
      .outbound_regs_msix_vector   (outbound_regs_msix_vector),
      .regs_outbound_msix          (regs_outbound_msix),
      .outbound_regs_pba_set_valid (outbound_regs_pba_set_valid),
      .outbound_regs_pba_set_vector(outbound_regs_pba_set_vector)
  );

  // quiesce request and acknowledge
  assign bridge_idle = (ingress_drain_idle == '1) && tracker_drain_idle && sched_drain_idle && flush_drain_idle &&
      (regs_drain_busy == '0);

  // the idle flags are a cycle late, so the acknowledge also waits for the request of two cycles back. Hosts were
  // then already closed, and nothing can have entered since the flags were sampled.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      quiesce_q      <= 1'b0;
      quiesce_held_q <= 1'b0;
      quiesce_ack_q  <= 1'b0;
    end else begin
      quiesce_q      <= drain_bridge_quiesce_req;
      quiesce_held_q <= drain_bridge_quiesce_req && quiesce_q;
      quiesce_ack_q  <= drain_bridge_quiesce_req && quiesce_held_q && bridge_idle;
    end
  end

  assign bridge_drain_quiesce_ack = quiesce_ack_q;

  // status read: index register, select from flops, output register. The busy flags are a cycle late, so they
  // join at the output register, and both then show the bridge at the end of the index cycle.
  if (DRAIN_STATUS_LATENCY != 3) begin : g_status_latency
    $error("the status pipeline has three stages");
  end

  always_ff @(posedge clk) begin
    status_host_q  <= drain_bridge_status_host;
    status_group_q <= drain_bridge_status_group;
  end

  always_comb begin
    status_sel = '0;
    status_sel.seq_completed = flush_regs_grp_state[status_host_q][status_group_q].seq_done;
    status_sel.seq_assigned = flush_regs_grp_state[status_host_q][status_group_q].seq_next;
    status_sel.last_error = flush_drain_last_err[status_host_q][status_group_q];
    status_sel.error_pending = flush_regs_grp_state[status_host_q][status_group_q].err ||
        (tracker_flush_epoch_err[status_host_q][status_group_q] != '0);
    status_sel.trackers = tracker_drain_trackers[status_host_q];
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_busy
    assign host_busy[h] = !ingress_drain_idle[h] || tracker_drain_busy[h] || flush_drain_busy[h] || regs_drain_busy[h];
  end

  always_ff @(posedge clk) begin
    status_sel_q       <= status_sel;
    status_busy_host_q <= status_host_q;
  end

  always_ff @(posedge clk) begin
    status_q      <= status_sel_q;
    status_q.busy <= host_busy[status_busy_host_q];
  end

  assign bridge_drain_status = status_q;

endmodule
