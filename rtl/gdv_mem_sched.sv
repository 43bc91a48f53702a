module gdv_mem_sched
  import gdv_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic    [  NUM_HOSTS-1:0]                   ingress_sched_row_valid,
    input  wrow_t   [  NUM_HOSTS-1:0]                   ingress_sched_row,
    output logic    [  NUM_HOSTS-1:0]                   sched_ingress_row_ready,
    input  logic                                        tracker_sched_aw_valid,
    input  aw_seg_t                                     tracker_sched_aw,
    output logic    [  NUM_HOSTS-1:0]                   sched_tracker_aw_afull,
    input  logic                                        tracker_sched_ar_valid,
    input  ar_seg_t                                     tracker_sched_ar,
    output logic    [  NUM_HOSTS-1:0]                   sched_tracker_ar_afull,
    output logic                                        sched_tracker_drop_valid,
    output logic    [   WR_TRK_W-1:0]                   sched_tracker_drop_tracker,
    input  logic    [  NUM_HOSTS-1:0]                   tracker_sched_drop_retire,
    input  logic    [  NUM_HOSTS-1:0][DRR_WEIGHT_W-1:0] regs_sched_weight,
    output logic                                        mem_awvalid,
    input  logic                                        mem_awready,
    output logic    [   MEM_ID_W-1:0]                   mem_awid,
    output logic    [ MEM_ADDR_W-1:0]                   mem_awaddr,
    output logic    [  AXI_LEN_W-1:0]                   mem_awlen,
    output logic    [ AXI_SIZE_W-1:0]                   mem_awsize,
    output logic    [AXI_BURST_W-1:0]                   mem_awburst,
    output logic                                        mem_awuser,
    output logic                                        mem_wvalid,
    input  logic                                        mem_wready,
    output logic    [ MEM_DATA_W-1:0]                   mem_wdata,
    output logic    [ MEM_STRB_W-1:0]                   mem_wstrb,
    output logic                                        mem_wlast,
    output logic                                        mem_arvalid,
    input  logic                                        mem_arready,
    output logic    [   MEM_ID_W-1:0]                   mem_arid,
    output logic    [ MEM_ADDR_W-1:0]                   mem_araddr,
    output logic    [  AXI_LEN_W-1:0]                   mem_arlen,
    output logic    [ AXI_SIZE_W-1:0]                   mem_arsize,
    output logic    [AXI_BURST_W-1:0]                   mem_arburst,
    output logic                                        sched_drain_idle
);

  localparam int unsigned AW_DEPTH = 16;
  localparam int unsigned AR_DEPTH = 8;
  localparam int unsigned QUEUE_AFULL_FREE = 2;
  localparam int unsigned COST_W = SEG_ROW_W + 1;
  localparam int unsigned DROP_COUNT_W = WR_TRK_W + 1;

  typedef struct packed {
    logic [HOST_W-1:0]     host;
    logic [MEM_ADDR_W-1:0] addr;
    logic [SEG_ROW_W-1:0]  rows;
    logic                  persistent;
  } mem_aw_t;

  typedef struct packed {
    logic [MEM_ADDR_W-1:0] addr;
    logic [SEG_ROW_W-1:0]  rows;
    logic [RD_TRK_W-1:0]   tracker;
  } mem_ar_t;

  logic    [NUM_HOSTS-1:0]                   aw_push;
  logic    [NUM_HOSTS-1:0]                   aw_pop;
  logic    [NUM_HOSTS-1:0]                   aw_empty;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NUM_HOSTS-1:0]                   aw_full;
  logic    [NUM_HOSTS-1:0]                   ar_full;
  /* verilator lint_on UNUSEDSIGNAL */
  aw_seg_t [NUM_HOSTS-1:0]                   aw_head;
  logic    [NUM_HOSTS-1:0][      COST_W-1:0] aw_cost;
  logic    [NUM_HOSTS-1:0]                   aw_issue_ready;
  logic    [NUM_HOSTS-1:0]                   aw_drop_ready;
  logic    [NUM_HOSTS-1:0]                   aw_grant;
  logic    [NUM_HOSTS-1:0]                   aw_drop_grant;
  logic    [NUM_HOSTS-1:0]                   aw_burst_pop;
  logic    [NUM_HOSTS-1:0][   SEG_ROW_W-1:0] aw_head_rows;
  logic                                      aw_advance;
  logic                                      aw_issue;
  aw_seg_t                                   aw_issue_seg;
  logic                                      aw_drop;
  aw_seg_t                                   aw_drop_seg;
  logic                                      mem_awvalid_q;
  mem_aw_t                                   mem_aw_q;
  logic                                      drop_valid_q;
  logic    [ WR_TRK_W-1:0]                   drop_tracker_q;
  logic    [NUM_HOSTS-1:0][DROP_COUNT_W-1:0] drop_pending_q;

  logic    [NUM_HOSTS-1:0]                   ar_push;
  logic    [NUM_HOSTS-1:0]                   ar_empty;
  ar_seg_t [NUM_HOSTS-1:0]                   ar_head;
  logic    [NUM_HOSTS-1:0][      COST_W-1:0] ar_cost;
  logic    [NUM_HOSTS-1:0]                   ar_grant;
  logic                                      ar_advance;
  logic                                      ar_issue;
  ar_seg_t                                   ar_issue_seg;
  logic                                      mem_arvalid_q;
  mem_ar_t                                   mem_ar_q;

  logic    [NUM_HOSTS-1:0]                   wbuf_burst_ready;
  logic    [NUM_HOSTS-1:0]                   wbuf_burst_drop;
  logic                                      wbuf_wq_full;
  logic                                      wbuf_empty;

  // per-host aw and ar queues
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    // unused, the afull outputs carry the flow control
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(AW_DEPTH+1)-1:0] aw_count;
    logic [$clog2(AR_DEPTH+1)-1:0] ar_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign aw_push[h] = tracker_sched_aw_valid && (tracker_sched_aw.host == HOST_W'(h));
    assign ar_push[h] = tracker_sched_ar_valid && (tracker_sched_ar.host == HOST_W'(h));

    gdv_sched_queue #(
        .WIDTH     ($bits(aw_seg_t)),
        .DEPTH     (AW_DEPTH),
        .AFULL_FREE(QUEUE_AFULL_FREE)
    ) u_aw_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (aw_push[h]),
        .push_data(tracker_sched_aw),
        .pop      (aw_pop[h]),
        .head_data(aw_head[h]),
        .empty    (aw_empty[h]),
        .full     (aw_full[h]),
        .afull    (sched_tracker_aw_afull[h]),
        .count    (aw_count)
    );

    gdv_sched_queue #(
        .WIDTH     ($bits(ar_seg_t)),
        .DEPTH     (AR_DEPTH),
        .AFULL_FREE(QUEUE_AFULL_FREE)
    ) u_ar_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (ar_push[h]),
        .push_data(tracker_sched_ar),
        .pop      (ar_grant[h]),
        .head_data(ar_head[h]),
        .empty    (ar_empty[h]),
        .full     (ar_full[h]),
        .afull    (sched_tracker_ar_afull[h]),
        .count    (ar_count)
    );

    // head segment state
    assign aw_cost[h] = COST_W'(aw_head[h].rows) + 1'b1;
    assign ar_cost[h] = COST_W'(ar_head[h].rows) + 1'b1;
    assign aw_drop_ready[h] = !aw_empty[h] && wbuf_burst_ready[h] && wbuf_burst_drop[h];
    assign aw_issue_ready[h] = !aw_empty[h] && wbuf_burst_ready[h] && !wbuf_burst_drop[h] && (drop_pending_q[h] == '0);
    assign aw_burst_pop[h] = aw_pop[h] && aw_head[h].burst_last;
    assign aw_head_rows[h] = aw_head[h].rows;
  end

  // aw arbitration
  assign aw_advance = (!mem_awvalid_q || mem_awready) && !wbuf_wq_full;

  gdv_drr #(
      .N       (NUM_HOSTS),
      .WEIGHT_W(DRR_WEIGHT_W),
      .COST_W  (COST_W)
  ) u_aw_drr (
      .clk    (clk),
      .rst_n  (rst_n),
      .ready  (aw_issue_ready),
      .backlog(~aw_empty),
      .cost   (aw_cost),
      .weight (regs_sched_weight),
      .advance(aw_advance),
      .grant  (aw_grant)
  );

  gdv_rr_arb #(
      .N(NUM_HOSTS)
  ) u_drop_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (aw_drop_ready),
      .advance(1'b1),
      .grant  (aw_drop_grant)
  );

  assign aw_pop = aw_grant | aw_drop_grant;

  always_comb begin
    aw_issue_seg = '0;
    aw_drop_seg  = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      aw_issue_seg = aw_issue_seg | (aw_head[h] & {$bits(aw_seg_t) {aw_grant[h]}});
      aw_drop_seg  = aw_drop_seg | (aw_head[h] & {$bits(aw_seg_t) {aw_drop_grant[h]}});
    end
  end

  assign aw_issue = (aw_grant != '0);
  assign aw_drop  = (aw_drop_grant != '0);

  // memory aw register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_awvalid_q <= 1'b0;
    end else if (!mem_awvalid_q || mem_awready) begin
      mem_awvalid_q <= aw_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_issue) begin
      mem_aw_q <= '{
          host: aw_issue_seg.host,
          addr: aw_issue_seg.addr,
          rows: aw_issue_seg.rows,
          persistent: aw_issue_seg.persistent
      };
    end
  end

  assign mem_awvalid = mem_awvalid_q;
  assign mem_awid    = MEM_ID_W'(mem_aw_q.host);
  assign mem_awaddr  = mem_aw_q.addr;
  assign mem_awlen   = AXI_LEN_W'(mem_aw_q.rows);
  assign mem_awsize  = MEM_AXI_SIZE;
  assign mem_awburst = AXI_BURST_INCR;
  assign mem_awuser  = mem_aw_q.persistent;

  // drop report and retire count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q   <= 1'b0;
      drop_pending_q <= '0;
    end else begin
      drop_valid_q <= aw_drop;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (aw_drop_grant[h] != tracker_sched_drop_retire[h]) begin
          drop_pending_q[h] <= aw_drop_grant[h] ? drop_pending_q[h] + 1'b1 : drop_pending_q[h] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_drop) begin
      drop_tracker_q <= aw_drop_seg.tracker;
    end
  end

  assign sched_tracker_drop_valid   = drop_valid_q;
  assign sched_tracker_drop_tracker = drop_tracker_q;

  // w buffer
  gdv_wbuf u_wbuf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingress_sched_row_valid(ingress_sched_row_valid),
      .ingress_sched_row      (ingress_sched_row),
      .sched_ingress_row_ready(sched_ingress_row_ready),
      .regs_sched_weight      (regs_sched_weight),
      .wbuf_sched_burst_ready (wbuf_burst_ready),
      .wbuf_sched_burst_drop  (wbuf_burst_drop),
      .wbuf_sched_wq_full     (wbuf_wq_full),
      .sched_wbuf_issue_grant (aw_grant),
      .sched_wbuf_drop_grant  (aw_drop_grant),
      .sched_wbuf_head_rows   (aw_head_rows),
      .sched_wbuf_burst_pop   (aw_burst_pop),
      .mem_wvalid             (mem_wvalid),
      .mem_wready             (mem_wready),
      .mem_wdata              (mem_wdata),
      .mem_wstrb              (mem_wstrb),
      .mem_wlast              (mem_wlast),
      .wbuf_sched_empty       (wbuf_empty)
  );

  // no memory write left to issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_drain_idle <= 1'b1;
    end else begin
      sched_drain_idle <= (aw_empty == '1) && !mem_awvalid_q && wbuf_empty;
    end
  end

  // ar arbitration and register
  assign ar_advance = !mem_arvalid_q || mem_arready;

  gdv_drr #(
      .N       (NUM_HOSTS),
      .WEIGHT_W(DRR_WEIGHT_W),
      .COST_W  (COST_W)
  ) u_ar_drr (
      .clk    (clk),
      .rst_n  (rst_n),
      .ready  (~ar_empty),
      .backlog(~ar_empty),
      .cost   (ar_cost),
      .weight (regs_sched_weight),
      .advance(ar_advance),
      .grant  (ar_grant)
  );

  always_comb begin
    ar_issue_seg = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ar_issue_seg = ar_issue_seg | (ar_head[h] & {$bits(ar_seg_t) {ar_grant[h]}});
    end
  end

  assign ar_issue = (ar_grant != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_arvalid_q <= 1'b0;
    end else if (ar_advance) begin
      mem_arvalid_q <= ar_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_issue) begin
      mem_ar_q <= '{addr: ar_issue_seg.addr, rows: ar_issue_seg.rows, tracker: ar_issue_seg.tracker};
    end
  end

  assign mem_arvalid = mem_arvalid_q;
  assign mem_arid    = MEM_ID_W'(mem_ar_q.tracker);
  assign mem_araddr  = mem_ar_q.addr;
  assign mem_arlen   = AXI_LEN_W'(mem_ar_q.rows);
  assign mem_arsize  = MEM_AXI_SIZE;
  assign mem_arburst = AXI_BURST_INCR;

endmodule
