module gdv_resp_route_chk
  import gdv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mem_bready,
    input logic mem_rvalid,
    input logic mem_rready,
    // upper id bits are zero in small builds
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MEM_ID_W-1:0] mem_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic mem_rlast,
    input logic tracker_route_rd_alloc_valid,
    // only tracker and host are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_trk_alloc_t tracker_route_rd_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_HOSTS-1:0] route_tracker_rd_free_valid,
    input logic [NUM_HOSTS-1:0][RD_TRK_W-1:0] route_tracker_rd_free_tracker,
    input logic [NUM_HOSTS-1:0] route_ingress_win_dec_valid,
    input logic [NUM_HOSTS-1:0] hin_rvalid,
    input logic [NUM_HOSTS-1:0] hin_rready,
    input logic [NUM_HOSTS-1:0][HOST_ID_W-1:0] hin_rid,
    input logic [NUM_HOSTS-1:0][HOST_DATA_W-1:0] hin_rdata,
    input logic [NUM_HOSTS-1:0][AXI_RESP_W-1:0] hin_rresp,
    input logic [NUM_HOSTS-1:0] hin_rlast,
    input logic arrive_valid_a1,
    input logic arrive_last_a1,
    // only the row within the tracker is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [RBUF_ROW_W-1:0] arrive_row_a1
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [NUM_RD_TRACKERS-1:0]             owned_q;
  logic [NUM_RD_TRACKERS-1:0]             landed_q;
  logic [NUM_RD_TRACKERS-1:0][HOST_W-1:0] owner_q;
  logic [       RD_TRK_W-1:0]             rid_tracker;

  assign rid_tracker = mem_rid[RD_TRK_W-1:0];

  // read tracker life, alloc to free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q  <= '0;
      landed_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (route_tracker_rd_free_valid[h]) begin
          owned_q[route_tracker_rd_free_tracker[h]] <= 1'b0;
        end
      end
      if (mem_rvalid && mem_rready && mem_rlast) begin
        landed_q[rid_tracker] <= 1'b1;
      end
      if (tracker_route_rd_alloc_valid) begin
        owned_q[tracker_route_rd_alloc.tracker]  <= 1'b1;
        landed_q[tracker_route_rd_alloc.tracker] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracker_route_rd_alloc_valid) begin
      owner_q[tracker_route_rd_alloc.tracker] <= tracker_route_rd_alloc.host;
    end
  end

  // memory ports never stall
  assert property (@(posedge clk) disable iff (!rst_n) mem_bready |=> mem_bready);
  assert property (@(posedge clk) disable iff (!rst_n) mem_rready |=> mem_rready);
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> mem_rready && mem_bready);

  // r beats only for trackers in use, never past four rows
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_rvalid && mem_rready |-> owned_q[rid_tracker] && !landed_q[rid_tracker]);
  assert property (@(posedge clk) disable iff (!rst_n)
    arrive_valid_a1 && !arrive_last_a1 |-> arrive_row_a1[RBUF_ROW_W-RD_TRK_W-1:0] != '1);
  assert property (@(posedge clk) disable iff (!rst_n)
    tracker_route_rd_alloc_valid |-> !owned_q[tracker_route_rd_alloc.tracker]);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    // a tracker is freed once, by its host, after its data landed
    assert property (@(posedge clk) disable iff (!rst_n)
      route_tracker_rd_free_valid[h] |-> owned_q[route_tracker_rd_free_tracker[h]] &&
        landed_q[route_tracker_rd_free_tracker[h]] &&
        (owner_q[route_tracker_rd_free_tracker[h]] == HOST_W'(h)));
    assert property (@(posedge clk) disable iff (!rst_n)
      route_tracker_rd_free_valid[h] == route_ingress_win_dec_valid[h]);

    // host r handshake
    assert property (@(posedge clk) disable iff (!rst_n)
      hin_rvalid[h] && !hin_rready[h] |=> hin_rvalid[h] &&
        $stable(
        {hin_rid[h], hin_rdata[h], hin_rresp[h], hin_rlast[h]}
    ));
  end

  for (genvar a = 0; a < NUM_HOSTS; a++) begin : g_pair
    for (genvar b = a + 1; b < NUM_HOSTS; b++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n)
        route_tracker_rd_free_valid[a] && route_tracker_rd_free_valid[b] |->
          route_tracker_rd_free_tracker[a] != route_tracker_rd_free_tracker[b]);
    end
  end

endmodule

bind gdv_resp_route gdv_resp_route_chk u_chk (.*);
