`include "gdv_prop_defs.svh"

module gdv_top_prop
  import gdv_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       drain_bridge_quiesce_req,
    input logic                                       quiesce_q,
    input logic                                       quiesce_held_q,
    input logic                                       quiesce_ack_q,
    input logic                                       bridge_idle,
    input logic                                       tracker_drain_idle,
    input logic                                       flush_drain_idle,
    input logic       [NUM_HOSTS-1:0]                 hin_awvalid,
    input logic       [NUM_HOSTS-1:0]                 hin_awready,
    input logic       [NUM_HOSTS-1:0]                 hin_arvalid,
    input logic       [NUM_HOSTS-1:0]                 hin_arready,
    input grp_state_t [NUM_HOSTS-1:0][NUM_GROUPS-1:0] flush_regs_grp_state
);

  localparam int unsigned POOL_COUNT_W = $clog2(NUM_WR_TRACKERS + 1);

  logic                 request_q;
  logic                 request_held_q;
  logic                 writes_free;
  logic                 flushes_done;
  logic [NUM_HOSTS-1:0] ingress_empty;
  logic                 path_empty;

  // request of the two cycles before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q      <= 1'b0;
      request_held_q <= 1'b0;
    end else begin
      request_q      <= drain_bridge_quiesce_req;
      request_held_q <= request_q;
    end
  end

  // no write tracker in use, and every flush given a sequence number completed
  assign writes_free = (u_tracker.u_wr_pool.free_count_q == POOL_COUNT_W'(NUM_WR_TRACKERS))
                    && (u_tracker.host_trackers == '0);

  always_comb begin
    flushes_done = 1'b1;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (flush_regs_grp_state[h][g].seq_next != flush_regs_grp_state[h][g].seq_done) begin
          flushes_done = 1'b0;
        end
      end
    end
  end

  // the stages that lead to a write tracker or a flush, each empty
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_empty
    assign ingress_empty[h] = !g_host[h].u_ingress.accept_lookup_valid && g_host[h].u_ingress.lookup_drain_idle
                           && g_host[h].u_ingress.stream_drain_idle;
  end

  assign path_empty = (ingress_empty == '1) && !u_tracker.valid_s2_q && (u_tracker.host_empty == '1)
                   && !u_flush.op_valid_q && (u_flush.ring_empty == '1);

  // lemmas of the unit proofs wr_tracker_idle and flush_idle
  `GDV_ASSUME(tracker_idle_free, !tracker_drain_idle || writes_free)
  `GDV_ASSUME(flush_idle_done, !flush_drain_idle || (flushes_done && (u_flush.ring_empty == '1)))

  // hosts closed from the drain point, and the acknowledge only for a quiet bridge
  `GDV_PROVE(closed_at_drain, !request_q || (((hin_awvalid & hin_awready) | (hin_arvalid & hin_arready)) == '0))
  `GDV_PROVE(ack_quiet, !quiesce_ack_q || (writes_free && flushes_done))
  `GDV_PROVE(ack_after_request, !quiesce_ack_q || (request_q && request_held_q))

  // request pipeline and idle flags, which the induction needs
  `GDV_PROVE(inv_request, quiesce_q == request_q)
  `GDV_PROVE(inv_held, !quiesce_held_q || (quiesce_q && request_held_q))
  `GDV_PROVE(inv_ack_held, !quiesce_ack_q || quiesce_held_q)
  `GDV_PROVE(inv_held_empty, !(quiesce_held_q && bridge_idle) || path_empty)
  `GDV_PROVE(inv_ack_empty, !quiesce_ack_q || (tracker_drain_idle && flush_drain_idle && path_empty))

endmodule

bind gdv_top gdv_top_prop u_prop (
    .*,
    .rst_n(rst_sync_n)
);
