module gdv_top_chk
  import gdv_pkg::*;
#(
    localparam int unsigned FREE_COUNT_W = $clog2(NUM_WR_TRACKERS + 1),
    localparam int unsigned RING_COUNT_W = $clog2(WBUF_ROWS_PER_HOST) + 1
) (
    input logic                                             clk,
    input logic                                             rst_sync_n,
    input logic                                             drain_bridge_quiesce_req,
    input logic                                             bridge_drain_quiesce_ack,
    // the error fields are left to the model
    /* verilator lint_off UNUSEDSIGNAL */
    input drain_status_t                                    bridge_drain_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             quiesce_held_q,
    input logic          [   NUM_HOSTS-1:0]                 hin_awvalid,
    input logic          [   NUM_HOSTS-1:0]                 hin_awready,
    input logic          [   NUM_HOSTS-1:0]                 hin_arvalid,
    input logic          [   NUM_HOSTS-1:0]                 hin_arready,
    input logic                                             mem_awvalid,
    input logic                                             mem_wvalid,
    input grp_state_t    [NUM_HOSTS-1:0][  NUM_GROUPS-1:0]  flush_regs_grp_state,
    input logic          [FREE_COUNT_W-1:0]                 wr_free_count,
    input logic          [NUM_HOSTS-1:0][RING_COUNT_W-1:0]  wbuf_ring_used
);

  logic writes_done;
  logic flushes_done;

  assign writes_done = (wr_free_count == FREE_COUNT_W'(NUM_WR_TRACKERS));

  always_comb begin
    flushes_done = 1'b1;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (flush_regs_grp_state[h][g].seq_next != flush_regs_grp_state[h][g].seq_done) begin
          flushes_done = 1'b0;
        end
      end
    end
  end

  // acknowledge only after two cycles of request, low from the cycle after it falls, held while it stays
  a_ack_request :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   bridge_drain_quiesce_ack |-> $past(drain_bridge_quiesce_req) && $past(drain_bridge_quiesce_req, 2));

  a_ack_falls :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !drain_bridge_quiesce_req |=> !bridge_drain_quiesce_ack);

  a_ack_holds :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   bridge_drain_quiesce_ack && drain_bridge_quiesce_req |=> bridge_drain_quiesce_ack);

  // an acknowledged bridge has every write tracker free, every flush completed and the W buffer empty
  a_ack_quiet :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   bridge_drain_quiesce_ack |-> writes_done && flushes_done && (wbuf_ring_used == '0) &&
                   !mem_awvalid && !mem_wvalid);

  // an entry read while acknowledged shows no work left
  a_status_quiet :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   bridge_drain_quiesce_ack && $past(bridge_drain_quiesce_ack, DRAIN_STATUS_LATENCY) |->
                   !bridge_drain_status.busy && (bridge_drain_status.trackers == '0) &&
                   (bridge_drain_status.seq_completed == bridge_drain_status.seq_assigned));

  quiesce_waits_for_writes: cover property (@(posedge clk) disable iff (!rst_sync_n)
                                            quiesce_held_q && !writes_done);

  quiesce_acknowledged: cover property (@(posedge clk) disable iff (!rst_sync_n) $rose(bridge_drain_quiesce_ack));

  host_handshake_at_request: cover property (@(posedge clk) disable iff (!rst_sync_n)
                                             $rose(drain_bridge_quiesce_req) &&
                                             |((hin_awvalid & hin_awready) | (hin_arvalid & hin_arready)));

  quiesce_abandoned: cover property (@(posedge clk) disable iff (!rst_sync_n)
                                     quiesce_held_q && !drain_bridge_quiesce_req && !bridge_drain_quiesce_ack);

endmodule

bind gdv_top gdv_top_chk u_chk (
    .*,
    .wr_free_count (u_tracker.u_wr_pool.free_count_q),
    .wbuf_ring_used(u_sched.u_wbuf.ring_used_q)
);
