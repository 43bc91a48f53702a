module gdv_outbound_fw
  import gdv_pkg::*;
  import gdv_outbound_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                fw_wvalid,
    output logic                                                fw_wready,
    input  logic       [    FW_DATA_W-1:0]                      fw_wdata,
    input  logic       [    FW_STRB_W-1:0]                      fw_wstrb,
    input  logic                                                fw_wlast,
    output logic                                                fw_bvalid,
    input  logic                                                fw_bready,
    output logic       [      FW_ID_W-1:0]                      fw_bid,
    output logic       [   AXI_RESP_W-1:0]                      fw_bresp,
    output logic                                                fw_rvalid,
    input  logic                                                fw_rready,
    output logic       [      FW_ID_W-1:0]                      fw_rid,
    output logic       [    FW_DATA_W-1:0]                      fw_rdata,
    output logic       [   AXI_RESP_W-1:0]                      fw_rresp,
    output logic                                                fw_rlast,
    input  logic                                                issue_router_valid,
    input  fw_wroute_t                                          issue_router_route,
    output logic                                                router_issue_ready,
    input  logic                                                issue_local_rd_valid,
    input  fw_err_rd_t                                          issue_local_rd,
    output logic                                                local_issue_rd_ready,
    output logic       [    NUM_HOSTS-1:0]                      router_port_w_valid,
    output fw_wbeat_t                                           router_port_w,
    input  logic       [    NUM_HOSTS-1:0]                      port_router_w_ready,
    input  logic       [    NUM_HOSTS-1:0]                      port_merge_b_valid,
    input  fw_b_t      [    NUM_HOSTS-1:0]                      port_merge_b,
    output logic       [    NUM_HOSTS-1:0]                      merge_port_b_ready,
    input  logic       [    NUM_HOSTS-1:0]                      port_merge_r_valid,
    input  fw_r_t      [    NUM_HOSTS-1:0]                      port_merge_r,
    output logic       [    NUM_HOSTS-1:0]                      merge_port_r_ready,
    output logic                                                merge_wr_done_valid,
    output logic       [      FW_ID_W-1:0]                      merge_wr_done_id,
    output logic       [      FW_ID_W-1:0]                      merge_wr_query_id,
    input  logic       [OUT_WIN_ALL_W-1:0]                      wr_merge_query_window,
    output logic                                                merge_rd_done_valid,
    output logic       [      FW_ID_W-1:0]                      merge_rd_done_id,
    output logic       [      FW_ID_W-1:0]                      merge_rd_query_id,
    input  logic       [OUT_WIN_ALL_W-1:0]                      rd_merge_query_window,
    output logic       [    NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] outbound_regs_win_fault
);

  localparam int unsigned SOURCES = NUM_HOSTS + 1;
  localparam int unsigned LOCAL = NUM_HOSTS;
  localparam int unsigned NUM_OUT_ALL = NUM_HOSTS * NUM_OUT_WINDOWS;

  // nothing is accepted in reset
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // firmware w beats
  logic      win_empty;
  logic      win_full;
  logic      win_pop;
  fw_wbeat_t win_head;
  fw_wbeat_t win_in;

  assign win_in = '{data: fw_wdata, strb: fw_wstrb, last: fw_wlast};

  logic unused_win_afull;
  logic [$clog2(2 + 1)-1:0] unused_win_count;

  gdv_fifo #(
      .WIDTH     ($bits(fw_wbeat_t)),
      .DEPTH     (2),
      .AFULL_FREE(1)
  ) u_win (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (fw_wvalid && fw_wready),
      .push_data(win_in),
      .pop      (win_pop),
      .head_data(win_head),
      .empty    (win_empty),
      .full     (win_full),
      .afull    (unused_win_afull),
      .count    (unused_win_count)
  );

  assign fw_wready = active_q && !win_full;

  // burst routing in aw order
  logic                                      route_empty;
  logic                                      route_full;
  logic                                      route_pop;
  fw_wroute_t                                route;

  logic                                      unused_route_afull;
  logic       [$clog2(OUT_INFLIGHT + 1)-1:0] unused_route_count;

  // the head sits in a register, as the route steers every w data pin of the host ports
  gdv_sched_queue #(
      .WIDTH     ($bits(fw_wroute_t)),
      .DEPTH     (OUT_INFLIGHT),
      .AFULL_FREE(1)
  ) u_route (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue_router_valid && !route_full),
      .push_data(issue_router_route),
      .pop      (route_pop),
      .head_data(route),
      .empty    (route_empty),
      .full     (route_full),
      .afull    (unused_route_afull),
      .count    (unused_route_count)
  );

  assign router_issue_ready = !route_full;

  // local write errors
  logic  lb_empty;
  logic  lb_full;
  logic  lb_push;
  logic  lb_pop;
  fw_b_t lb_head;
  fw_b_t lb_in;

  assign lb_in = '{id: route.id, resp: RESP_SLVERR, host_err: 1'b0};

  logic unused_local_b_afull;
  logic [$clog2(2 + 1)-1:0] unused_local_b_count;

  gdv_fifo #(
      .WIDTH     ($bits(fw_b_t)),
      .DEPTH     (2),
      .AFULL_FREE(1)
  ) u_local_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (lb_push),
      .push_data(lb_in),
      .pop      (lb_pop),
      .head_data(lb_head),
      .empty    (lb_empty),
      .full     (lb_full),
      .afull    (unused_local_b_afull),
      .count    (unused_local_b_count)
  );

  // w steering, beats of a miss are dropped
  logic beat_valid;
  logic beat_take;

  assign beat_valid = !win_empty && !route_empty;
  assign router_port_w = win_head;

  always_comb begin
    router_port_w_valid = '0;
    beat_take = 1'b0;
    lb_push = 1'b0;
    if (beat_valid) begin
      if (route.hit) begin
        router_port_w_valid[route.host] = 1'b1;
        beat_take = port_router_w_ready[route.host];
      end else begin
        beat_take = !win_head.last || !lb_full;
        lb_push   = beat_take && win_head.last;
      end
    end
  end

  assign win_pop   = beat_take;
  assign route_pop = beat_take && win_head.last;

  // local read errors
  logic                           lr_empty;
  logic                           lr_full;
  logic                           lr_pop;
  fw_err_rd_t                     lr_head;
  logic       [    AXI_LEN_W-1:0] lr_beat_q;
  fw_r_t                          lr_beat;

  logic                           unused_local_r_afull;
  logic       [$clog2(2 + 1)-1:0] unused_local_r_count;

  gdv_fifo #(
      .WIDTH     ($bits(fw_err_rd_t)),
      .DEPTH     (2),
      .AFULL_FREE(1)
  ) u_local_r (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue_local_rd_valid && !lr_full),
      .push_data(issue_local_rd),
      .pop      (lr_pop),
      .head_data(lr_head),
      .empty    (lr_empty),
      .full     (lr_full),
      .afull    (unused_local_r_afull),
      .count    (unused_local_r_count)
  );

  assign local_issue_rd_ready = !lr_full;
  assign lr_beat = '{
          id: lr_head.id,
          data: '0,
          resp: RESP_SLVERR,
          last: (lr_beat_q == lr_head.len),
          host_err: 1'b0
      };

  // b merge
  logic  [SOURCES-1:0] b_req;
  logic  [SOURCES-1:0] b_grant;
  logic                b_load;
  fw_b_t               b_sel;
  logic                b_valid_q;
  logic                unused_b_host_err;
  fw_b_t               b_q;

  assign b_req  = {!lb_empty, port_merge_b_valid};
  assign b_load = (b_req != '0) && (!b_valid_q || fw_bready);

  gdv_rr_arb #(
      .N(SOURCES)
  ) u_b_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (b_req),
      .advance(b_load),
      .grant  (b_grant)
  );

  always_comb begin
    b_sel = lb_head;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (b_grant[h]) begin
        b_sel = port_merge_b[h];
      end
    end
  end

  assign merge_port_b_ready = b_load ? b_grant[NUM_HOSTS-1:0] : '0;
  assign lb_pop = b_load && b_grant[LOCAL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
    end else if (fw_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_q <= b_sel;
    end
  end

  assign unused_b_host_err = b_q.host_err;
  assign fw_bvalid = b_valid_q;
  assign fw_bid = b_q.id;
  assign fw_bresp = b_q.resp;

  // the id table is released as the response is taken, the output register keeps the order
  assign merge_wr_done_valid = b_load;
  assign merge_wr_done_id = b_sel.id;
  assign merge_wr_query_id = b_sel.id;

  // r merge, one burst at a time
  logic  [SOURCES-1:0] r_req;
  logic  [SOURCES-1:0] r_arb_grant;
  logic  [SOURCES-1:0] r_grant;
  logic  [SOURCES-1:0] r_lock_q;
  logic                r_locked_q;
  logic                r_any;
  logic                r_load;
  fw_r_t               r_sel;
  logic                r_valid_q;
  logic                unused_r_host_err;
  fw_r_t               r_q;

  assign r_req   = {!lr_empty, port_merge_r_valid};
  // the load is formed from the requests, as the arbiter grants whenever one is raised
  assign r_grant = r_locked_q ? (r_req & r_lock_q) : r_arb_grant;
  assign r_any   = r_locked_q ? ((r_req & r_lock_q) != '0) : (r_req != '0);
  assign r_load  = r_any && (!r_valid_q || fw_rready);

  gdv_rr_arb #(
      .N(SOURCES)
  ) u_r_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (r_req),
      .advance(r_load && !r_locked_q),
      .grant  (r_arb_grant)
  );

  always_comb begin
    r_sel = lr_beat;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (r_grant[h]) begin
        r_sel = port_merge_r[h];
      end
    end
  end

  assign merge_port_r_ready = r_load ? r_grant[NUM_HOSTS-1:0] : '0;
  assign lr_pop = r_load && r_grant[LOCAL] && lr_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_locked_q <= 1'b0;
      r_lock_q   <= '0;
      lr_beat_q  <= '0;
    end else begin
      if (r_load) begin
        r_locked_q <= !r_sel.last;
        r_lock_q   <= r_grant;
      end
      if (r_load && r_grant[LOCAL]) begin
        lr_beat_q <= lr_beat.last ? '0 : lr_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (r_load) begin
      r_valid_q <= 1'b1;
    end else if (fw_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_load) begin
      r_q <= r_sel;
    end
  end

  assign unused_r_host_err = r_q.host_err;
  assign fw_rvalid = r_valid_q;
  assign fw_rid = r_q.id;
  assign fw_rdata = r_q.data;
  assign fw_rresp = r_q.resp;
  assign fw_rlast = r_q.last;

  assign merge_rd_done_valid = r_load && r_sel.last;
  assign merge_rd_done_id = r_sel.id;
  assign merge_rd_query_id = r_sel.id;

  // window faults from host error responses
  logic [NUM_OUT_ALL-1:0] fault_next;
  logic [NUM_OUT_ALL-1:0] fault_q;

  always_comb begin
    fault_next = '0;
    if (b_load && (b_grant[LOCAL] == 1'b0) && b_sel.host_err) begin
      fault_next[wr_merge_query_window] = 1'b1;
    end
    if (r_load && (r_grant[LOCAL] == 1'b0) && r_sel.host_err) begin
      fault_next[rd_merge_query_window] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q <= '0;
    end else begin
      fault_q <= fault_next;
    end
  end

  assign outbound_regs_win_fault = fault_q;

endmodule
