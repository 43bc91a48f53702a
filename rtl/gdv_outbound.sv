module gdv_outbound
  import gdv_pkg::*;
  import gdv_outbound_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic         [  NUM_HOSTS-1:0]                      host_link_up,
    input  logic                                                fw_awvalid,
    output logic                                                fw_awready,
    input  logic         [    FW_ID_W-1:0]                      fw_awid,
    input  logic         [  FW_ADDR_W-1:0]                      fw_awaddr,
    input  logic         [  AXI_LEN_W-1:0]                      fw_awlen,
    input  logic         [ AXI_SIZE_W-1:0]                      fw_awsize,
    input  logic         [AXI_BURST_W-1:0]                      fw_awburst,
    input  logic                                                fw_wvalid,
    output logic                                                fw_wready,
    input  logic         [  FW_DATA_W-1:0]                      fw_wdata,
    input  logic         [  FW_STRB_W-1:0]                      fw_wstrb,
    input  logic                                                fw_wlast,
    output logic                                                fw_bvalid,
    input  logic                                                fw_bready,
    output logic         [    FW_ID_W-1:0]                      fw_bid,
    output logic         [ AXI_RESP_W-1:0]                      fw_bresp,
    input  logic                                                fw_arvalid,
    output logic                                                fw_arready,
    input  logic         [    FW_ID_W-1:0]                      fw_arid,
    input  logic         [  FW_ADDR_W-1:0]                      fw_araddr,
    input  logic         [  AXI_LEN_W-1:0]                      fw_arlen,
    input  logic         [ AXI_SIZE_W-1:0]                      fw_arsize,
    input  logic         [AXI_BURST_W-1:0]                      fw_arburst,
    output logic                                                fw_rvalid,
    input  logic                                                fw_rready,
    output logic         [    FW_ID_W-1:0]                      fw_rid,
    output logic         [  FW_DATA_W-1:0]                      fw_rdata,
    output logic         [ AXI_RESP_W-1:0]                      fw_rresp,
    output logic                                                fw_rlast,
    output logic         [  NUM_HOSTS-1:0]                      hout_awvalid,
    input  logic         [  NUM_HOSTS-1:0]                      hout_awready,
    output logic         [  NUM_HOSTS-1:0][    HOST_M_ID_W-1:0] hout_awid,
    output logic         [  NUM_HOSTS-1:0][    HOST_ADDR_W-1:0] hout_awaddr,
    output logic         [  NUM_HOSTS-1:0][      AXI_LEN_W-1:0] hout_awlen,
    output logic         [  NUM_HOSTS-1:0][     AXI_SIZE_W-1:0] hout_awsize,
    output logic         [  NUM_HOSTS-1:0][    AXI_BURST_W-1:0] hout_awburst,
    output logic         [  NUM_HOSTS-1:0]                      hout_wvalid,
    input  logic         [  NUM_HOSTS-1:0]                      hout_wready,
    output logic         [  NUM_HOSTS-1:0][    HOST_DATA_W-1:0] hout_wdata,
    output logic         [  NUM_HOSTS-1:0][    HOST_STRB_W-1:0] hout_wstrb,
    output logic         [  NUM_HOSTS-1:0]                      hout_wlast,
    input  logic         [  NUM_HOSTS-1:0]                      hout_bvalid,
    output logic         [  NUM_HOSTS-1:0]                      hout_bready,
    input  logic         [  NUM_HOSTS-1:0][    HOST_M_ID_W-1:0] hout_bid,
    input  logic         [  NUM_HOSTS-1:0][     AXI_RESP_W-1:0] hout_bresp,
    output logic         [  NUM_HOSTS-1:0]                      hout_arvalid,
    input  logic         [  NUM_HOSTS-1:0]                      hout_arready,
    output logic         [  NUM_HOSTS-1:0][    HOST_M_ID_W-1:0] hout_arid,
    output logic         [  NUM_HOSTS-1:0][    HOST_ADDR_W-1:0] hout_araddr,
    output logic         [  NUM_HOSTS-1:0][      AXI_LEN_W-1:0] hout_arlen,
    output logic         [  NUM_HOSTS-1:0][     AXI_SIZE_W-1:0] hout_arsize,
    output logic         [  NUM_HOSTS-1:0][    AXI_BURST_W-1:0] hout_arburst,
    input  logic         [  NUM_HOSTS-1:0]                      hout_rvalid,
    output logic         [  NUM_HOSTS-1:0]                      hout_rready,
    input  logic         [  NUM_HOSTS-1:0][    HOST_M_ID_W-1:0] hout_rid,
    input  logic         [  NUM_HOSTS-1:0][    HOST_DATA_W-1:0] hout_rdata,
    input  logic         [  NUM_HOSTS-1:0][     AXI_RESP_W-1:0] hout_rresp,
    input  logic         [  NUM_HOSTS-1:0]                      hout_rlast,
    input  out_win_cfg_t [  NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] regs_outbound_win_cfg,
    output logic         [  NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] outbound_regs_win_fault,
    output logic                                                outbound_regs_miss,
    output logic         [  FW_ADDR_W-1:0]                      outbound_regs_miss_addr,
    input  logic         [  NUM_HOSTS-1:0]                      flush_outbound_rec_valid,
    input  record_req_t  [  NUM_HOSTS-1:0]                      flush_outbound_rec,
    output logic         [  NUM_HOSTS-1:0]                      outbound_flush_rec_ready,
    input  logic         [  NUM_HOSTS-1:0]                      regs_outbound_msg_valid,
    input  logic         [  NUM_HOSTS-1:0][       VECTOR_W-1:0] regs_outbound_msg_vector,
    output logic         [  NUM_HOSTS-1:0]                      outbound_regs_msg_ready,
    output logic         [  NUM_HOSTS-1:0][       VECTOR_W-1:0] outbound_regs_msix_vector,
    input  msix_entry_t  [  NUM_HOSTS-1:0]                      regs_outbound_msix,
    output logic         [  NUM_HOSTS-1:0]                      outbound_regs_pba_set_valid,
    output logic         [  NUM_HOSTS-1:0][       VECTOR_W-1:0] outbound_regs_pba_set_vector
);

  // registered link state for the sticky down records, as the raw input arrives late
  logic [NUM_HOSTS-1:0] link_down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_down_q <= '0;
    end else begin
      link_down_q <= ~host_link_up;
    end
  end

  // lookups
  fw_req_t                       aw_req;
  fw_req_t                       ar_req;
  logic                          wr_issue_valid;
  fw_issue_t                     wr_issue;
  logic                          wr_issue_drop;
  logic                          wr_issue_ready;
  logic                          rd_issue_valid;
  fw_issue_t                     rd_issue;
  logic                          rd_issue_drop;
  logic                          rd_issue_ready;
  logic                          merge_wr_done_valid;
  logic      [      FW_ID_W-1:0] merge_wr_done_id;
  logic      [      FW_ID_W-1:0] merge_wr_query_id;
  logic      [OUT_WIN_ALL_W-1:0] wr_merge_query_window;
  logic                          merge_rd_done_valid;
  logic      [      FW_ID_W-1:0] merge_rd_done_id;
  logic      [      FW_ID_W-1:0] merge_rd_query_id;
  logic      [OUT_WIN_ALL_W-1:0] rd_merge_query_window;
  logic                          wr_miss;
  logic      [    FW_ADDR_W-1:0] wr_miss_addr;
  logic                          rd_miss;
  logic      [    FW_ADDR_W-1:0] rd_miss_addr;

  assign aw_req = '{id: fw_awid, addr: fw_awaddr, len: fw_awlen, size: fw_awsize, burst: fw_awburst};
  assign ar_req = '{id: fw_arid, addr: fw_araddr, len: fw_arlen, size: fw_arsize, burst: fw_arburst};

  gdv_outbound_lookup u_wr_lookup (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .link_lookup_down         (link_down_q),
      .fw_lookup_valid          (fw_awvalid),
      .fw_lookup_req            (aw_req),
      .lookup_fw_ready          (fw_awready),
      .regs_outbound_win_cfg    (regs_outbound_win_cfg),
      .lookup_issue_valid       (wr_issue_valid),
      .lookup_issue             (wr_issue),
      .lookup_issue_drop        (wr_issue_drop),
      .issue_lookup_ready       (wr_issue_ready),
      .merge_lookup_done_valid  (merge_wr_done_valid),
      .merge_lookup_done_id     (merge_wr_done_id),
      .merge_lookup_query_id    (merge_wr_query_id),
      .lookup_merge_query_window(wr_merge_query_window),
      .lookup_regs_miss         (wr_miss),
      .lookup_regs_miss_addr    (wr_miss_addr)
  );

  gdv_outbound_lookup u_rd_lookup (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .link_lookup_down         (link_down_q),
      .fw_lookup_valid          (fw_arvalid),
      .fw_lookup_req            (ar_req),
      .lookup_fw_ready          (fw_arready),
      .regs_outbound_win_cfg    (regs_outbound_win_cfg),
      .lookup_issue_valid       (rd_issue_valid),
      .lookup_issue             (rd_issue),
      .lookup_issue_drop        (rd_issue_drop),
      .issue_lookup_ready       (rd_issue_ready),
      .merge_lookup_done_valid  (merge_rd_done_valid),
      .merge_lookup_done_id     (merge_rd_done_id),
      .merge_lookup_query_id    (merge_rd_query_id),
      .lookup_merge_query_window(rd_merge_query_window),
      .lookup_regs_miss         (rd_miss),
      .lookup_regs_miss_addr    (rd_miss_addr)
  );

  // a write miss wins the address when both miss in one cycle
  assign outbound_regs_miss = wr_miss || rd_miss;
  assign outbound_regs_miss_addr = wr_miss ? wr_miss_addr : rd_miss_addr;

  // issue to a host port or the local error responder
  logic       [   HOST_W-1:0] wr_issue_host;
  logic       [   HOST_W-1:0] rd_issue_host;
  logic       [NUM_HOSTS-1:0] issue_port_aw_valid;
  logic       [NUM_HOSTS-1:0] port_issue_aw_ready;
  logic       [NUM_HOSTS-1:0] issue_port_ar_valid;
  logic       [NUM_HOSTS-1:0] port_issue_ar_ready;
  logic                       issue_router_valid;
  fw_wroute_t                 issue_router_route;
  logic                       router_issue_ready;
  logic                       issue_local_rd_valid;
  fw_err_rd_t                 issue_local_rd;
  logic                       local_issue_rd_ready;

  assign wr_issue_host = HOST_W'(wr_issue.window >> OUT_WIN_W);
  assign rd_issue_host = HOST_W'(rd_issue.window >> OUT_WIN_W);

  assign wr_issue_ready = router_issue_ready && (!wr_issue.hit || port_issue_aw_ready[wr_issue_host]);
  assign issue_router_valid = wr_issue_valid && wr_issue_ready;
  assign issue_router_route = '{hit: wr_issue.hit, host: wr_issue_host, id: wr_issue.id};

  assign rd_issue_ready = rd_issue.hit ? port_issue_ar_ready[rd_issue_host] : local_issue_rd_ready;
  assign issue_local_rd_valid = rd_issue_valid && !rd_issue.hit;
  assign issue_local_rd = '{id: rd_issue.id, len: rd_issue.len};

  always_comb begin
    issue_port_aw_valid = '0;
    issue_port_ar_valid = '0;
    if (wr_issue_valid && wr_issue_ready && wr_issue.hit) begin
      issue_port_aw_valid[wr_issue_host] = 1'b1;
    end
    if (rd_issue_valid && rd_issue.hit) begin
      issue_port_ar_valid[rd_issue_host] = 1'b1;
    end
  end

  // firmware side
  logic      [NUM_HOSTS-1:0] router_port_w_valid;
  fw_wbeat_t                 router_port_w;
  logic      [NUM_HOSTS-1:0] port_router_w_ready;
  logic      [NUM_HOSTS-1:0] port_merge_b_valid;
  fw_b_t     [NUM_HOSTS-1:0] port_merge_b;
  logic      [NUM_HOSTS-1:0] merge_port_b_ready;
  logic      [NUM_HOSTS-1:0] port_merge_r_valid;
  fw_r_t     [NUM_HOSTS-1:0] port_merge_r;
  logic      [NUM_HOSTS-1:0] merge_port_r_ready;

  gdv_outbound_fw u_fw (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fw_wvalid              (fw_wvalid),
      .fw_wready              (fw_wready),
      .fw_wdata               (fw_wdata),
      .fw_wstrb               (fw_wstrb),
      .fw_wlast               (fw_wlast),
      .fw_bvalid              (fw_bvalid),
      .fw_bready              (fw_bready),
      .fw_bid                 (fw_bid),
      .fw_bresp               (fw_bresp),
      .fw_rvalid              (fw_rvalid),
      .fw_rready              (fw_rready),
      .fw_rid                 (fw_rid),
      .fw_rdata               (fw_rdata),
      .fw_rresp               (fw_rresp),
      .fw_rlast               (fw_rlast),
      .issue_router_valid     (issue_router_valid),
      .issue_router_route     (issue_router_route),
      .router_issue_ready     (router_issue_ready),
      .issue_local_rd_valid   (issue_local_rd_valid),
      .issue_local_rd         (issue_local_rd),
      .local_issue_rd_ready   (local_issue_rd_ready),
      .router_port_w_valid    (router_port_w_valid),
      .router_port_w          (router_port_w),
      .port_router_w_ready    (port_router_w_ready),
      .port_merge_b_valid     (port_merge_b_valid),
      .port_merge_b           (port_merge_b),
      .merge_port_b_ready     (merge_port_b_ready),
      .port_merge_r_valid     (port_merge_r_valid),
      .port_merge_r           (port_merge_r),
      .merge_port_r_ready     (merge_port_r_ready),
      .merge_wr_done_valid    (merge_wr_done_valid),
      .merge_wr_done_id       (merge_wr_done_id),
      .merge_wr_query_id      (merge_wr_query_id),
      .wr_merge_query_window  (wr_merge_query_window),
      .merge_rd_done_valid    (merge_rd_done_valid),
      .merge_rd_done_id       (merge_rd_done_id),
      .merge_rd_query_id      (merge_rd_query_id),
      .rd_merge_query_window  (rd_merge_query_window),
      .outbound_regs_win_fault(outbound_regs_win_fault)
  );

  // host masters
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_port
    gdv_outbound_port #(
        .HOST(h)
    ) u_port (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .host_link_up                (host_link_up[h]),
        .issue_port_aw_valid         (issue_port_aw_valid[h]),
        .issue_port_aw               (wr_issue),
        .issue_port_aw_drop          (wr_issue_drop),
        .port_issue_aw_ready         (port_issue_aw_ready[h]),
        .issue_port_ar_valid         (issue_port_ar_valid[h]),
        .issue_port_ar               (rd_issue),
        .issue_port_ar_drop          (rd_issue_drop),
        .port_issue_ar_ready         (port_issue_ar_ready[h]),
        .router_port_w_valid         (router_port_w_valid[h]),
        .router_port_w               (router_port_w),
        .port_router_w_ready         (port_router_w_ready[h]),
        .port_merge_b_valid          (port_merge_b_valid[h]),
        .port_merge_b                (port_merge_b[h]),
        .merge_port_b_ready          (merge_port_b_ready[h]),
        .port_merge_r_valid          (port_merge_r_valid[h]),
        .port_merge_r                (port_merge_r[h]),
        .merge_port_r_ready          (merge_port_r_ready[h]),
        .flush_outbound_rec_valid    (flush_outbound_rec_valid[h]),
        .flush_outbound_rec          (flush_outbound_rec[h]),
        .outbound_flush_rec_ready    (outbound_flush_rec_ready[h]),
        .regs_outbound_msg_valid     (regs_outbound_msg_valid[h]),
        .regs_outbound_msg_vector    (regs_outbound_msg_vector[h]),
        .outbound_regs_msg_ready     (outbound_regs_msg_ready[h]),
        .outbound_regs_msix_vector   (outbound_regs_msix_vector[h]),
        .regs_outbound_msix          (regs_outbound_msix[h]),
        .outbound_regs_pba_set_valid (outbound_regs_pba_set_valid[h]),
        .outbound_regs_pba_set_vector(outbound_regs_pba_set_vector[h]),
        .hout_awvalid                (hout_awvalid[h]),
        .hout_awready                (hout_awready[h]),
        .hout_awid                   (hout_awid[h]),
        .hout_awaddr                 (hout_awaddr[h]),
        .hout_awlen                  (hout_awlen[h]),
        .hout_awsize                 (hout_awsize[h]),
        .hout_awburst                (hout_awburst[h]),
        .hout_wvalid                 (hout_wvalid[h]),
        .hout_wready                 (hout_wready[h]),
        .hout_wdata                  (hout_wdata[h]),
        .hout_wstrb                  (hout_wstrb[h]),
        .hout_wlast                  (hout_wlast[h]),
        .hout_bvalid                 (hout_bvalid[h]),
        .hout_bready                 (hout_bready[h]),
        .hout_bid                    (hout_bid[h]),
        .hout_bresp                  (hout_bresp[h]),
        .hout_arvalid                (hout_arvalid[h]),
        .hout_arready                (hout_arready[h]),
        .hout_arid                   (hout_arid[h]),
        .hout_araddr                 (hout_araddr[h]),
        .hout_arlen                  (hout_arlen[h]),
        .hout_arsize                 (hout_arsize[h]),
        .hout_arburst                (hout_arburst[h]),
        .hout_rvalid                 (hout_rvalid[h]),
        .hout_rready                 (hout_rready[h]),
        .hout_rid                    (hout_rid[h]),
        .hout_rdata                  (hout_rdata[h]),
        .hout_rresp                  (hout_rresp[h]),
        .hout_rlast                  (hout_rlast[h])
    );
  end

endmodule
