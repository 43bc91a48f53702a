module gdv_outbound_port
  import gdv_pkg::*;
  import gdv_outbound_pkg::*;
#(
    parameter int unsigned HOST = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          host_link_up,
    input  logic                          issue_port_aw_valid,
    input  fw_issue_t                     issue_port_aw,
    input  logic                          issue_port_aw_drop,
    output logic                          port_issue_aw_ready,
    input  logic                          issue_port_ar_valid,
    input  fw_issue_t                     issue_port_ar,
    input  logic                          issue_port_ar_drop,
    output logic                          port_issue_ar_ready,
    input  logic                          router_port_w_valid,
    input  fw_wbeat_t                     router_port_w,
    output logic                          port_router_w_ready,
    output logic                          port_merge_b_valid,
    output fw_b_t                         port_merge_b,
    input  logic                          merge_port_b_ready,
    output logic                          port_merge_r_valid,
    output fw_r_t                         port_merge_r,
    input  logic                          merge_port_r_ready,
    input  logic                          flush_outbound_rec_valid,
    input  record_req_t                   flush_outbound_rec,
    output logic                          outbound_flush_rec_ready,
    input  logic                          regs_outbound_msg_valid,
    input  logic        [   VECTOR_W-1:0] regs_outbound_msg_vector,
    output logic                          outbound_regs_msg_ready,
    output logic        [   VECTOR_W-1:0] outbound_regs_msix_vector,
    input  msix_entry_t                   regs_outbound_msix,
    output logic                          outbound_regs_pba_set_valid,
    output logic        [   VECTOR_W-1:0] outbound_regs_pba_set_vector,
    output logic                          hout_awvalid,
    input  logic                          hout_awready,
    output logic        [HOST_M_ID_W-1:0] hout_awid,
    output logic        [HOST_ADDR_W-1:0] hout_awaddr,
    output logic        [  AXI_LEN_W-1:0] hout_awlen,
    output logic        [ AXI_SIZE_W-1:0] hout_awsize,
    output logic        [AXI_BURST_W-1:0] hout_awburst,
    output logic                          hout_wvalid,
    input  logic                          hout_wready,
    output logic        [HOST_DATA_W-1:0] hout_wdata,
    output logic        [HOST_STRB_W-1:0] hout_wstrb,
    output logic                          hout_wlast,
    input  logic                          hout_bvalid,
    output logic                          hout_bready,
    input  logic        [HOST_M_ID_W-1:0] hout_bid,
    input  logic        [ AXI_RESP_W-1:0] hout_bresp,
    output logic                          hout_arvalid,
    input  logic                          hout_arready,
    output logic        [HOST_M_ID_W-1:0] hout_arid,
    output logic        [HOST_ADDR_W-1:0] hout_araddr,
    output logic        [  AXI_LEN_W-1:0] hout_arlen,
    output logic        [ AXI_SIZE_W-1:0] hout_arsize,
    output logic        [AXI_BURST_W-1:0] hout_arburst,
    input  logic                          hout_rvalid,
    output logic                          hout_rready,
    input  logic        [HOST_M_ID_W-1:0] hout_rid,
    input  logic        [HOST_DATA_W-1:0] hout_rdata,
    input  logic        [ AXI_RESP_W-1:0] hout_rresp,
    input  logic                          hout_rlast
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned FW_QUEUE_DEPTH = 2;
  localparam int unsigned FW_COUNT_W = $clog2(FW_QUEUE_DEPTH + 1);
  localparam int unsigned RESP_QUEUE_DEPTH = 2;
  localparam int unsigned LANE_W = BLOCK_LSB - BEAT_LSB;
  localparam int unsigned RECORD_WORD_W = RECORD_ADDR_LSB - REG_WORD_LSB;
  localparam logic [HOST_STRB_W-1:0] RECORD_STRB = HOST_STRB_W'({(RECORD_W / 8) {1'b1}});
  localparam logic [HOST_STRB_W-1:0] MESSAGE_STRB = HOST_STRB_W'({REG_STRB_W{1'b1}});

  typedef enum logic [1:0] {
    JOB_FW,
    JOB_FAKE,
    JOB_RECORD,
    JOB_MESSAGE
  } job_kind_e;

  // w beats owed, one entry per aw in aw order
  typedef struct packed {
    job_kind_e           kind;
    logic [RECORD_W-1:0] data;
    logic [LANE_W-1:0]   lane;
    logic [FW_ID_W-1:0]  id;
  } job_t;

  typedef struct packed {
    logic [HOST_M_ID_W-1:0] id;
    logic [HOST_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]   len;
  } addr_beat_t;

  typedef struct packed {
    logic [HOST_M_ID_W-1:0] id;
    axi_resp_e              resp;
    logic                   host_err;
  } host_b_t;

  // nothing is accepted in reset
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // the rise cycle still counts as down, the host is served from the cycle after it
  logic link_up_q;
  logic host_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b1;
    end else begin
      link_up_q <= host_link_up;
    end
  end

  assign host_up = host_link_up && link_up_q;

  // firmware request queues
  logic                                       fw_aw_empty;
  logic                                       fw_aw_full;
  logic                                       fw_aw_pop;
  fw_issue_t                                  fw_aw;
  logic                                       fw_ar_empty;
  logic                                       fw_ar_full;
  logic                                       fw_ar_pop;
  fw_issue_t                                  fw_ar;

  logic                                       unused_fw_aw_afull;
  logic      [$clog2(FW_QUEUE_DEPTH + 1)-1:0] fw_aw_count;

  gdv_fifo #(
      .WIDTH     ($bits(fw_issue_t)),
      .DEPTH     (FW_QUEUE_DEPTH),
      .AFULL_FREE(1)
  ) u_fw_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue_port_aw_valid && !fw_aw_full),
      .push_data(issue_port_aw),
      .pop      (fw_aw_pop),
      .head_data(fw_aw),
      .empty    (fw_aw_empty),
      .full     (fw_aw_full),
      .afull    (unused_fw_aw_afull),
      .count    (fw_aw_count)
  );

  logic unused_fw_ar_afull;
  logic [$clog2(FW_QUEUE_DEPTH + 1)-1:0] fw_ar_count;

  gdv_fifo #(
      .WIDTH     ($bits(fw_issue_t)),
      .DEPTH     (FW_QUEUE_DEPTH),
      .AFULL_FREE(1)
  ) u_fw_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue_port_ar_valid && !fw_ar_full),
      .push_data(issue_port_ar),
      .pop      (fw_ar_pop),
      .head_data(fw_ar),
      .empty    (fw_ar_empty),
      .full     (fw_ar_full),
      .afull    (unused_fw_ar_afull),
      .count    (fw_ar_count)
  );

  assign port_issue_aw_ready = !fw_aw_full;
  assign port_issue_ar_ready = !fw_ar_full;

  // drop marks of the queued bursts, head first. They are sticky and take the registered link state, so a
  // burst still queued in the fall cycle is refused whatever the link does later. A grant also needs the link
  // up in its own cycle, so the last new burst is presented in the fall cycle.
  logic [FW_QUEUE_DEPTH-1:0] fw_aw_drop_q;
  logic [FW_QUEUE_DEPTH-1:0] fw_aw_drop;
  logic [FW_QUEUE_DEPTH-1:0] fw_aw_drop_next;
  logic [FW_QUEUE_DEPTH-1:0] fw_ar_drop_q;
  logic [FW_QUEUE_DEPTH-1:0] fw_ar_drop;
  logic [FW_QUEUE_DEPTH-1:0] fw_ar_drop_next;
  logic [    FW_COUNT_W-1:0] fw_aw_slot;
  logic [    FW_COUNT_W-1:0] fw_ar_slot;
  logic                      fw_aw_head_drop;
  logic                      fw_ar_head_drop;

  assign fw_aw_drop = fw_aw_drop_q | {FW_QUEUE_DEPTH{!link_up_q}};
  assign fw_ar_drop = fw_ar_drop_q | {FW_QUEUE_DEPTH{!link_up_q}};
  assign fw_aw_slot = fw_aw_count - FW_COUNT_W'(fw_aw_pop);
  assign fw_ar_slot = fw_ar_count - FW_COUNT_W'(fw_ar_pop);
  assign fw_aw_head_drop = fw_aw_drop[0];
  assign fw_ar_head_drop = fw_ar_drop[0];

  always_comb begin
    fw_aw_drop_next = fw_aw_pop ? (fw_aw_drop >> 1) : fw_aw_drop;
    fw_ar_drop_next = fw_ar_pop ? (fw_ar_drop >> 1) : fw_ar_drop;
    for (int i = 0; i < FW_QUEUE_DEPTH; i++) begin
      if (issue_port_aw_valid && !fw_aw_full && (fw_aw_slot == FW_COUNT_W'(i))) begin
        fw_aw_drop_next[i] = issue_port_aw_drop;
      end
      if (issue_port_ar_valid && !fw_ar_full && (fw_ar_slot == FW_COUNT_W'(i))) begin
        fw_ar_drop_next[i] = issue_port_ar_drop;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_aw_drop_q <= '0;
      fw_ar_drop_q <= '0;
    end else begin
      fw_aw_drop_q <= fw_aw_drop_next;
      fw_ar_drop_q <= fw_ar_drop_next;
    end
  end

  // write grant, records and messages ahead of firmware bursts
  logic                            aw_valid_q;
  addr_beat_t                      aw_q;
  logic                            aw_load;
  addr_beat_t                      aw_next;
  logic                            job_push;
  job_t                            job_next;
  logic                            job_full;
  logic                            job_empty;
  logic                            job_pop;
  job_t                            job;
  logic                            can_issue;
  logic                            rec_valid;
  logic                            msg_valid;
  logic                            rec_msg_valid_q;
  logic       [      VECTOR_W-1:0] rec_msg_vector_q;
  logic                            rec_msg_clear;
  logic                            rec_take;
  logic                            fw_aw_grant;
  logic                            fw_aw_fake;
  logic       [OUT_INFLIGHT_W-1:0] wr_outstanding_q;
  logic                            wr_done;
  record_t                         record_data;

  assign can_issue = (!aw_valid_q || hout_awready) && !job_full;
  assign rec_valid = flush_outbound_rec_valid && active_q;
  assign msg_valid = regs_outbound_msg_valid && active_q;

  always_comb begin
    record_data = '0;
    record_data.tag = flush_outbound_rec.tag;
    record_data.group = RECORD_GROUP_W'(flush_outbound_rec.group);
    record_data.status = flush_outbound_rec.status;
    record_data.seq = flush_outbound_rec.seq;
    record_data.host = REG_DATA_W'(HOST);
  end

  always_comb begin
    aw_load                      = 1'b0;
    aw_next                      = '0;
    job_push                     = 1'b0;
    job_next                     = '0;
    rec_msg_clear                = 1'b0;
    rec_take                     = 1'b0;
    outbound_flush_rec_ready     = 1'b0;
    outbound_regs_msg_ready      = 1'b0;
    outbound_regs_msix_vector    = regs_outbound_msg_vector;
    outbound_regs_pba_set_valid  = 1'b0;
    outbound_regs_pba_set_vector = '0;
    fw_aw_grant                  = 1'b0;
    fw_aw_fake                   = 1'b0;

    if (rec_msg_valid_q) begin
      outbound_regs_msix_vector = rec_msg_vector_q;
      if (!host_up) begin
        rec_msg_clear = 1'b1;
      end else if (can_issue) begin
        rec_msg_clear = 1'b1;
        if (regs_outbound_msix.masked) begin
          outbound_regs_pba_set_valid  = 1'b1;
          outbound_regs_pba_set_vector = rec_msg_vector_q;
        end else begin
          aw_load = 1'b1;
          aw_next = '{id: MESSAGE_ID, addr: regs_outbound_msix.addr, len: '0};
          job_push = 1'b1;
          job_next = '{
              kind: JOB_MESSAGE,
              data: RECORD_W'(regs_outbound_msix.data),
              lane: regs_outbound_msix.addr[BEAT_LSB-1:REG_WORD_LSB],
              id: '0
          };
        end
      end
    end else if (rec_valid) begin
      if (!host_up) begin
        outbound_flush_rec_ready = 1'b1;
      end else if (can_issue) begin
        outbound_flush_rec_ready = 1'b1;
        rec_take = 1'b1;
        aw_load = 1'b1;
        aw_next = '{id: RECORD_ID, addr: flush_outbound_rec.addr, len: '0};
        job_push = 1'b1;
        job_next = '{
            kind: JOB_RECORD,
            data: record_data,
            lane: {flush_outbound_rec.addr[BEAT_LSB-1:RECORD_ADDR_LSB], RECORD_WORD_W'(0)},
            id: '0
        };
      end
    end else if (msg_valid) begin
      if (!host_up) begin
        outbound_regs_msg_ready = 1'b1;
      end else if (can_issue) begin
        outbound_regs_msg_ready = 1'b1;
        if (regs_outbound_msix.masked) begin
          outbound_regs_pba_set_valid  = 1'b1;
          outbound_regs_pba_set_vector = regs_outbound_msg_vector;
        end else begin
          aw_load = 1'b1;
          aw_next = '{id: MESSAGE_ID, addr: regs_outbound_msix.addr, len: '0};
          job_push = 1'b1;
          job_next = '{
              kind: JOB_MESSAGE,
              data: RECORD_W'(regs_outbound_msix.data),
              lane: regs_outbound_msix.addr[BEAT_LSB-1:REG_WORD_LSB],
              id: '0
          };
        end
      end
    end else if (!fw_aw_empty) begin
      if (!fw_aw_head_drop) begin
        if (host_up && can_issue) begin
          fw_aw_grant = 1'b1;
          aw_load = 1'b1;
          aw_next = '{id: {1'b0, fw_aw.id}, addr: fw_aw.addr, len: fw_aw.len};
          job_push = 1'b1;
          job_next = '{kind: JOB_FW, data: '0, lane: '0, id: fw_aw.id};
        end
      end else if ((wr_outstanding_q == '0) && !job_full) begin
        // answer locally only once earlier host responses are out, to keep id order
        fw_aw_fake = 1'b1;
        job_push   = 1'b1;
        job_next   = '{kind: JOB_FAKE, data: '0, lane: '0, id: fw_aw.id};
      end
    end
  end

  assign fw_aw_pop = fw_aw_grant || fw_aw_fake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_msg_valid_q  <= 1'b0;
      rec_msg_vector_q <= '0;
    end else if (rec_take) begin
      rec_msg_valid_q  <= 1'b1;
      rec_msg_vector_q <= VECTOR_W'(flush_outbound_rec.group);
    end else if (rec_msg_clear) begin
      rec_msg_valid_q <= 1'b0;
    end
  end

  // aw register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
    end else if (hout_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_q <= aw_next;
    end
  end

  assign hout_awvalid = aw_valid_q;
  assign hout_awid    = aw_q.id;
  assign hout_awaddr  = aw_q.addr;
  assign hout_awlen   = aw_q.len;
  assign hout_awsize  = HOST_AXI_SIZE;
  assign hout_awburst = AXI_BURST_INCR;

  // w jobs
  logic unused_job_afull;
  logic [$clog2(JOB_DEPTH + 1)-1:0] unused_job_count;

  gdv_fifo #(
      .WIDTH     ($bits(job_t)),
      .DEPTH     (JOB_DEPTH),
      .AFULL_FREE(1)
  ) u_job (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (job_push),
      .push_data(job_next),
      .pop      (job_pop),
      .head_data(job),
      .empty    (job_empty),
      .full     (job_full),
      .afull    (unused_job_afull),
      .count    (unused_job_count)
  );

  // w register
  logic                    w_valid_q;
  fw_wbeat_t               w_q;
  logic                    w_free;
  logic                    w_load;
  fw_wbeat_t               w_next;
  logic                    fake_b_valid_q;
  logic      [FW_ID_W-1:0] fake_b_id_q;
  logic                    fake_b_set;
  logic                    beat_take;

  assign w_free = !w_valid_q || hout_wready;

  always_comb begin
    w_load = 1'b0;
    w_next = '0;
    job_pop = 1'b0;
    port_router_w_ready = 1'b0;
    beat_take = 1'b0;
    fake_b_set = 1'b0;
    if (!job_empty) begin
      case (job.kind)
        JOB_RECORD: begin
          w_load = w_free;
          job_pop = w_free;
          w_next.data = HOST_DATA_W'(job.data) << (REG_DATA_W * job.lane);
          w_next.strb = RECORD_STRB << (REG_STRB_W * job.lane);
          w_next.last = 1'b1;
        end
        JOB_MESSAGE: begin
          w_load = w_free;
          job_pop = w_free;
          w_next.data = HOST_DATA_W'(job.data[REG_DATA_W-1:0]) << (REG_DATA_W * job.lane);
          w_next.strb = MESSAGE_STRB << (REG_STRB_W * job.lane);
          w_next.last = 1'b1;
        end
        JOB_FW: begin
          port_router_w_ready = w_free;
          beat_take = router_port_w_valid && w_free;
          w_load = beat_take;
          w_next = router_port_w;
          job_pop = beat_take && router_port_w.last;
        end
        default: begin
          port_router_w_ready = !router_port_w.last || !fake_b_valid_q;
          beat_take = router_port_w_valid && port_router_w_ready;
          job_pop = beat_take && router_port_w.last;
          fake_b_set = job_pop;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
    end else if (hout_wready) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_q <= w_next;
    end
  end

  assign hout_wvalid = w_valid_q;
  assign hout_wdata  = w_q.data;
  assign hout_wstrb  = w_q.strb;
  assign hout_wlast  = w_q.last;

  // host b
  logic    b_empty;
  logic    b_full;
  logic    b_pop;
  host_b_t b_head;
  host_b_t b_in;

  assign b_in.id = hout_bid;
  assign b_in.resp = axi_resp_e'(hout_bresp);
  assign b_in.host_err = hout_bresp[1];

  logic unused_b_afull;
  logic [$clog2(RESP_QUEUE_DEPTH + 1)-1:0] unused_b_count;

  gdv_fifo #(
      .WIDTH     ($bits(host_b_t)),
      .DEPTH     (RESP_QUEUE_DEPTH),
      .AFULL_FREE(1)
  ) u_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (hout_bvalid && hout_bready),
      .push_data(b_in),
      .pop      (b_pop),
      .head_data(b_head),
      .empty    (b_empty),
      .full     (b_full),
      .afull    (unused_b_afull),
      .count    (unused_b_count)
  );

  assign hout_bready = active_q && !b_full;

  // a local error response goes first, because it is only created with no host b owed
  always_comb begin
    port_merge_b_valid = 1'b0;
    port_merge_b = '0;
    b_pop = 1'b0;
    wr_done = 1'b0;
    if (fake_b_valid_q) begin
      port_merge_b_valid = 1'b1;
      port_merge_b = '{id: fake_b_id_q, resp: RESP_SLVERR, host_err: 1'b0};
    end else if (!b_empty) begin
      if (b_head.id[HOST_M_ID_W-1]) begin
        b_pop = 1'b1;
      end else begin
        port_merge_b_valid = 1'b1;
        port_merge_b = '{id: b_head.id[FW_ID_W-1:0], resp: b_head.resp, host_err: b_head.host_err};
        b_pop = merge_port_b_ready;
        wr_done = merge_port_b_ready;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fake_b_valid_q <= 1'b0;
      fake_b_id_q    <= '0;
    end else if (fake_b_set) begin
      fake_b_valid_q <= 1'b1;
      fake_b_id_q    <= job.id;
    end else if (merge_port_b_ready) begin
      fake_b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_outstanding_q <= '0;
    end else begin
      wr_outstanding_q <= wr_outstanding_q + OUT_INFLIGHT_W'(fw_aw_grant) - OUT_INFLIGHT_W'(wr_done);
    end
  end

  // read requests
  logic                            ar_valid_q;
  addr_beat_t                      ar_q;
  logic                            ar_grant;
  logic                            ar_fake;
  logic       [OUT_INFLIGHT_W-1:0] rd_outstanding_q;
  logic                            rd_done;
  logic                            fake_r_valid_q;
  logic       [       FW_ID_W-1:0] fake_r_id_q;
  logic       [     AXI_LEN_W-1:0] fake_r_left_q;

  assign ar_grant  = !fw_ar_empty && !fw_ar_head_drop && host_up && (!ar_valid_q || hout_arready);
  assign ar_fake   = !fw_ar_empty && fw_ar_head_drop && (rd_outstanding_q == '0) && !fake_r_valid_q;
  assign fw_ar_pop = ar_grant || ar_fake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_grant) begin
      ar_valid_q <= 1'b1;
    end else if (hout_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_grant) begin
      ar_q <= '{id: {1'b0, fw_ar.id}, addr: fw_ar.addr, len: fw_ar.len};
    end
  end

  assign hout_arvalid = ar_valid_q;
  assign hout_arid    = ar_q.id;
  assign hout_araddr  = ar_q.addr;
  assign hout_arlen   = ar_q.len;
  assign hout_arsize  = HOST_AXI_SIZE;
  assign hout_arburst = AXI_BURST_INCR;

  // host r
  logic  r_empty;
  logic  r_full;
  logic  r_pop;
  fw_r_t r_head;
  fw_r_t r_in;

  assign r_in.id = hout_rid[FW_ID_W-1:0];
  assign r_in.data = hout_rdata;
  assign r_in.resp = axi_resp_e'(hout_rresp);
  assign r_in.last = hout_rlast;
  assign r_in.host_err = hout_rresp[1];

  logic unused_r_afull;
  logic [$clog2(RESP_QUEUE_DEPTH + 1)-1:0] unused_r_count;

  gdv_fifo #(
      .WIDTH     ($bits(fw_r_t)),
      .DEPTH     (RESP_QUEUE_DEPTH),
      .AFULL_FREE(1)
  ) u_r (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (hout_rvalid && hout_rready),
      .push_data(r_in),
      .pop      (r_pop),
      .head_data(r_head),
      .empty    (r_empty),
      .full     (r_full),
      .afull    (unused_r_afull),
      .count    (unused_r_count)
  );

  assign hout_rready = active_q && !r_full;

  always_comb begin
    port_merge_r_valid = 1'b0;
    port_merge_r = r_head;
    r_pop = 1'b0;
    rd_done = 1'b0;
    if (fake_r_valid_q) begin
      port_merge_r_valid = 1'b1;
      port_merge_r = '{id: fake_r_id_q, data: '0, resp: RESP_SLVERR, last: (fake_r_left_q == '0), host_err: 1'b0};
    end else if (!r_empty) begin
      port_merge_r_valid = 1'b1;
      r_pop = merge_port_r_ready;
      rd_done = merge_port_r_ready && r_head.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fake_r_valid_q <= 1'b0;
      fake_r_id_q    <= '0;
      fake_r_left_q  <= '0;
    end else if (ar_fake) begin
      fake_r_valid_q <= 1'b1;
      fake_r_id_q    <= fw_ar.id;
      fake_r_left_q  <= fw_ar.len;
    end else if (fake_r_valid_q && merge_port_r_ready) begin
      fake_r_left_q <= fake_r_left_q - 1'b1;
      if (fake_r_left_q == '0) begin
        fake_r_valid_q <= 1'b0;
      end
    end
  end

  // both steps are formed ahead of the late r ready, which then only selects one
  logic [OUT_INFLIGHT_W-1:0] rd_outstanding_up;
  logic [OUT_INFLIGHT_W-1:0] rd_outstanding_down;

  assign rd_outstanding_up   = rd_outstanding_q + 1'b1;
  assign rd_outstanding_down = rd_outstanding_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding_q <= '0;
    end else if (ar_grant && !rd_done) begin
      rd_outstanding_q <= rd_outstanding_up;
    end else if (rd_done && !ar_grant) begin
      rd_outstanding_q <= rd_outstanding_down;
    end
  end

  logic unused_port;
  assign unused_port = ^{fw_aw.hit, fw_aw.window, fw_ar.hit, fw_ar.window, hout_rid[HOST_M_ID_W-1]};

endmodule
