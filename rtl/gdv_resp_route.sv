module gdv_resp_route
  import gdv_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic          [ NUM_HOSTS-1:0]                  host_link_up,
    input  logic                                            mem_bvalid,
    output logic                                            mem_bready,
    // bid is the host number, the upper bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [  MEM_ID_W-1:0]                  mem_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [AXI_RESP_W-1:0]                  mem_bresp,
    input  logic                                            mem_rvalid,
    output logic                                            mem_rready,
    // rid is the read tracker, upper bits are zero in small builds
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [  MEM_ID_W-1:0]                  mem_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [MEM_DATA_W-1:0]                  mem_rdata,
    input  logic          [AXI_RESP_W-1:0]                  mem_rresp,
    input  logic                                            mem_rlast,
    output logic                                            route_tracker_b_valid,
    output mem_b_t                                          route_tracker_b,
    input  logic          [ NUM_HOSTS-1:0]                  ingress_route_rd_alloc_valid,
    input  rd_alloc_t     [ NUM_HOSTS-1:0]                  ingress_route_rd_alloc,
    output logic          [ NUM_HOSTS-1:0]                  route_ingress_rd_credit,
    output logic          [ NUM_HOSTS-1:0][  RD_SLOT_W-1:0] route_ingress_rd_credit_slot,
    input  logic                                            tracker_route_rd_alloc_valid,
    input  rd_trk_alloc_t                                   tracker_route_rd_alloc,
    output logic          [ NUM_HOSTS-1:0]                  route_tracker_rd_free_valid,
    output logic          [ NUM_HOSTS-1:0][   RD_TRK_W-1:0] route_tracker_rd_free_tracker,
    output logic          [ NUM_HOSTS-1:0]                  route_ingress_win_dec_valid,
    output logic          [ NUM_HOSTS-1:0][      WIN_W-1:0] route_ingress_win_dec_window,
    input  logic          [ NUM_HOSTS-1:0]                  regs_route_rsp_valid,
    input  reg_rsp_t      [ NUM_HOSTS-1:0]                  regs_route_rsp,
    input  logic          [ NUM_HOSTS-1:0]                  flush_route_rsp_valid,
    input  reg_rsp_t      [ NUM_HOSTS-1:0]                  flush_route_rsp,
    output logic          [ NUM_HOSTS-1:0]                  hin_rvalid,
    input  logic          [ NUM_HOSTS-1:0]                  hin_rready,
    output logic          [ NUM_HOSTS-1:0][  HOST_ID_W-1:0] hin_rid,
    output logic          [ NUM_HOSTS-1:0][HOST_DATA_W-1:0] hin_rdata,
    output logic          [ NUM_HOSTS-1:0][ AXI_RESP_W-1:0] hin_rresp,
    output logic          [ NUM_HOSTS-1:0]                  hin_rlast
);

  localparam int unsigned ROW_IN_TRK_W = RBUF_ROW_W - RD_TRK_W;

  // memory b
  logic bready_q;
  logic b_valid_q;
  mem_b_t b_q;

  // memory r arrival
  logic rready_q;
  logic r_fire;
  logic [RD_TRK_W-1:0] r_tracker;
  logic [ROW_IN_TRK_W-1:0] r_row;
  logic [NUM_RD_TRACKERS-1:0][ROW_IN_TRK_W-1:0] row_count_q;
  logic [ROW_IN_TRK_W-1:0] arrive_row_next_a1;
  logic arrive_bank_a1;
  logic arrive_valid_a1;
  logic [RBUF_ROW_W-1:0] arrive_row_a1;
  logic [MEM_DATA_W-1:0] arrive_data_a1;
  logic [AXI_RESP_W-1:0] arrive_resp_a1;
  logic arrive_last_a1;
  logic [RD_TRK_W-1:0] arrive_tracker_a1;
  logic arrive_discard_a1;
  logic arrive_valid_a2;
  logic arrive_discard_a2;
  logic [RD_TRK_W-1:0] arrive_tracker_a2;
  logic [HOST_W-1:0] arrive_host_a2;
  logic [RD_SLOT_W-1:0] arrive_slot_a2;
  logic arrive_seg_a2;
  logic [WIN_W-1:0] arrive_window_a2;

  // read tracker table
  logic [NUM_RD_TRACKERS-1:0][HOST_W-1:0] table_host_q;
  logic [NUM_RD_TRACKERS-1:0][RD_SLOT_W-1:0] table_slot_q;
  logic [NUM_RD_TRACKERS-1:0] table_seg_q;
  logic [NUM_RD_TRACKERS-1:0][WIN_W-1:0] table_window_q;
  logic [NUM_RD_TRACKERS-1:0] table_discard_q;
  logic [NUM_HOSTS-1:0] order_table_alloc_discard;
  logic [NUM_HOSTS-1:0] order_table_alloc_seg;
  logic [NUM_HOSTS-1:0] return_table_discard_valid;
  logic [NUM_HOSTS-1:0][RD_TRK_W-1:0] return_table_discard_tracker;

  // per-host paths
  logic [NUM_HOSTS-1:0] tracker_order_alloc_valid;
  logic [NUM_HOSTS-1:0] arrive_host_valid_a2;
  logic [NUM_HOSTS-1:0] discard_return_free_valid_a2;
  logic [NUM_HOSTS-1:0] order_return_pick_valid;
  gdv_route_pkg::rd_pick_t [NUM_HOSTS-1:0] order_return_pick;
  logic [NUM_HOSTS-1:0] return_order_pick_ready;
  logic [NUM_HOSTS-1:0] return_order_done_valid;
  logic [NUM_HOSTS-1:0][RD_SLOT_W-1:0] return_order_done_slot;
  logic [NUM_HOSTS-1:0][RD_SLOTS-1:0] order_return_stale;
  logic [NUM_HOSTS-1:0][1:0] return_buffer_rd_req;
  logic [NUM_HOSTS-1:0][1:0][RBUF_ROW_W-1:0] return_buffer_rd_row;
  logic [NUM_HOSTS-1:0][1:0] buffer_return_rd_grant;
  logic [1:0][AXI_RESP_W-1:0] buffer_return_rd_resp;
  logic [1:0][MEM_DATA_W-1:0] buffer_return_rd_data;

  // both readies rise out of reset and stay high
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
      rready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      rready_q <= 1'b1;
    end
  end

  assign mem_bready = bready_q;
  assign mem_rready = rready_q;

  // b to the write tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= mem_bvalid && bready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_bvalid && bready_q) begin
      b_q.host <= mem_bid[HOST_W-1:0];
      b_q.resp <= axi_resp_e'(mem_bresp);
    end
  end

  assign route_tracker_b_valid = b_valid_q;
  assign route_tracker_b = b_q;

  // r beats land in the tracker's rows
  assign r_fire = mem_rvalid && rready_q;
  assign r_tracker = mem_rid[RD_TRK_W-1:0];

  // the count moves one stage late, to keep the tracker decode off the input ports, so a beat
  // right behind one of the same tracker takes its row from a1
  assign arrive_row_next_a1 = arrive_last_a1 ? '0 : arrive_row_a1[ROW_IN_TRK_W-1:0] + 1'b1;
  assign r_row = (arrive_valid_a1 && (arrive_tracker_a1 == r_tracker)) ? arrive_row_next_a1 : row_count_q[r_tracker];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_count_q <= '0;
    end else if (arrive_valid_a1) begin
      row_count_q[arrive_tracker_a1] <= arrive_row_next_a1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_a1 <= 1'b0;
    end else begin
      arrive_valid_a1 <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      arrive_row_a1     <= {r_tracker, r_row};
      arrive_data_a1    <= mem_rdata;
      arrive_resp_a1    <= mem_rresp;
      arrive_last_a1    <= mem_rlast;
      arrive_tracker_a1 <= r_tracker;
    end
  end

  // buffer bank by row bit 0. a one-beat burst of an odd tracker goes to bank 1, because
  // 32-byte reads all land in row 0 and would otherwise share bank 0 with their own returns.
  assign arrive_bank_a1 = arrive_row_a1[0] ^
      (arrive_tracker_a1[0] && arrive_last_a1 && (arrive_row_a1[ROW_IN_TRK_W-1:0] == '0));

  // a tracker disposed in this cycle counts as discarded
  always_comb begin
    arrive_discard_a1 = table_discard_q[arrive_tracker_a1];
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (return_table_discard_valid[h] && (return_table_discard_tracker[h] == arrive_tracker_a1)) begin
        arrive_discard_a1 = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_a2 <= 1'b0;
    end else begin
      arrive_valid_a2 <= arrive_valid_a1 && arrive_last_a1;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_valid_a1 && arrive_last_a1) begin
      arrive_discard_a2 <= arrive_discard_a1;
      arrive_tracker_a2 <= arrive_tracker_a1;
      arrive_host_a2    <= table_host_q[arrive_tracker_a1];
      arrive_slot_a2    <= table_slot_q[arrive_tracker_a1];
      arrive_seg_a2     <= table_seg_q[arrive_tracker_a1];
      arrive_window_a2  <= table_window_q[arrive_tracker_a1];
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_arrive
    assign arrive_host_valid_a2[h] = arrive_valid_a2 && !arrive_discard_a2 && (arrive_host_a2 == HOST_W'(h));
    assign discard_return_free_valid_a2[h] = arrive_valid_a2 && arrive_discard_a2 && (arrive_host_a2 == HOST_W'(h));
  end

  // tracker table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_discard_q <= '0;
    end else begin
      if (tracker_route_rd_alloc_valid) begin
        table_discard_q[tracker_route_rd_alloc.tracker] <= order_table_alloc_discard[tracker_route_rd_alloc.host];
      end
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (return_table_discard_valid[h]) begin
          table_discard_q[return_table_discard_tracker[h]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracker_route_rd_alloc_valid) begin
      table_host_q[tracker_route_rd_alloc.tracker] <= tracker_route_rd_alloc.host;
      table_slot_q[tracker_route_rd_alloc.tracker] <= tracker_route_rd_alloc.slot;
      table_seg_q[tracker_route_rd_alloc.tracker]    <= order_table_alloc_seg[tracker_route_rd_alloc.host];
      table_window_q[tracker_route_rd_alloc.tracker] <= tracker_route_rd_alloc.window;
    end
  end

  gdv_rd_buffer u_buffer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .arrive_buffer_wr_valid_a1(arrive_valid_a1),
      .arrive_buffer_wr_addr_a1 (arrive_row_a1[RBUF_ROW_W-1:1]),
      .arrive_buffer_wr_bank_a1 (arrive_bank_a1),
      .arrive_buffer_wr_data_a1 (arrive_data_a1),
      .arrive_buffer_wr_resp_a1 (arrive_resp_a1),
      .return_buffer_rd_req     (return_buffer_rd_req),
      .return_buffer_rd_row     (return_buffer_rd_row),
      .buffer_return_rd_grant   (buffer_return_rd_grant),
      .buffer_return_rd_resp    (buffer_return_rd_resp),
      .buffer_return_rd_data    (buffer_return_rd_data)
  );

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assign tracker_order_alloc_valid[h] = tracker_route_rd_alloc_valid && (tracker_route_rd_alloc.host == HOST_W'(h));

    gdv_rd_order u_order (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .host_link_up             (host_link_up[h]),
        .ingress_order_alloc_valid(ingress_route_rd_alloc_valid[h]),
        .ingress_order_alloc      (ingress_route_rd_alloc[h]),
        .order_ingress_credit     (route_ingress_rd_credit[h]),
        .order_ingress_credit_slot(route_ingress_rd_credit_slot[h]),
        .tracker_order_alloc_valid(tracker_order_alloc_valid[h]),
        .tracker_order_alloc      (tracker_route_rd_alloc),
        .order_table_alloc_discard(order_table_alloc_discard[h]),
        .order_table_alloc_seg    (order_table_alloc_seg[h]),
        .regs_order_rsp_valid     (regs_route_rsp_valid[h]),
        .regs_order_rsp           (regs_route_rsp[h]),
        .flush_order_rsp_valid    (flush_route_rsp_valid[h]),
        .flush_order_rsp          (flush_route_rsp[h]),
        .arrive_order_valid_a2    (arrive_host_valid_a2[h]),
        .arrive_order_slot_a2     (arrive_slot_a2),
        .arrive_order_seg_a2      (arrive_seg_a2),
        .order_return_pick_valid  (order_return_pick_valid[h]),
        .order_return_pick        (order_return_pick[h]),
        .return_order_pick_ready  (return_order_pick_ready[h]),
        .return_order_done_valid  (return_order_done_valid[h]),
        .return_order_done_slot   (return_order_done_slot[h]),
        .order_return_stale       (order_return_stale[h])
    );

    gdv_rd_return u_return (
        .clk                           (clk),
        .rst_n                         (rst_n),
        .host_link_up                  (host_link_up[h]),
        .order_return_pick_valid       (order_return_pick_valid[h]),
        .order_return_pick             (order_return_pick[h]),
        .return_order_pick_ready       (return_order_pick_ready[h]),
        .return_order_done_valid       (return_order_done_valid[h]),
        .return_order_done_slot        (return_order_done_slot[h]),
        .order_return_stale            (order_return_stale[h]),
        .arrive_return_valid_a2        (arrive_host_valid_a2[h]),
        .arrive_return_tracker_a2      (arrive_tracker_a2),
        .discard_return_free_valid_a2  (discard_return_free_valid_a2[h]),
        .discard_return_free_tracker_a2(arrive_tracker_a2),
        .discard_return_free_window_a2 (arrive_window_a2),
        .return_table_discard_valid    (return_table_discard_valid[h]),
        .return_table_discard_tracker  (return_table_discard_tracker[h]),
        .return_buffer_rd_req          (return_buffer_rd_req[h]),
        .return_buffer_rd_row          (return_buffer_rd_row[h]),
        .buffer_return_rd_grant        (buffer_return_rd_grant[h]),
        .buffer_return_rd_resp         (buffer_return_rd_resp),
        .buffer_return_rd_data         (buffer_return_rd_data),
        .route_tracker_rd_free_valid   (route_tracker_rd_free_valid[h]),
        .route_tracker_rd_free_tracker (route_tracker_rd_free_tracker[h]),
        .route_ingress_win_dec_valid   (route_ingress_win_dec_valid[h]),
        .route_ingress_win_dec_window  (route_ingress_win_dec_window[h]),
        .hin_rvalid                    (hin_rvalid[h]),
        .hin_rready                    (hin_rready[h]),
        .hin_rid                       (hin_rid[h]),
        .hin_rdata                     (hin_rdata[h]),
        .hin_rresp                     (hin_rresp[h]),
        .hin_rlast                     (hin_rlast[h])
    );
  end

endmodule
