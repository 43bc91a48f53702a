module gdv_wr_tracker_chk
  import gdv_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic      [NUM_HOSTS-1:0]               host_link_up,
    input logic      [NUM_HOSTS-1:0]               link_up_q,
    input logic      [NUM_HOSTS-1:0]               ingress_tracker_seg_valid,
    input seg_t      [NUM_HOSTS-1:0]               ingress_tracker_seg,
    input logic      [NUM_HOSTS-1:0]               tracker_ingress_seg_ready,
    input logic                                    tracker_sched_ar_valid,
    input logic                                    tracker_flush_op_valid,
    // only the op field is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input flush_op_t                               tracker_flush_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    tracker_regs_op_valid,
    input logic      [NUM_HOSTS-1:0]               held_push,
    input logic      [NUM_HOSTS-1:0]               held_pop,
    input logic      [NUM_HOSTS-1:0]               held_head_ready,
    input logic      [NUM_HOSTS-1:0]               release_ready,
    input logic                                    read_s2,
    input logic                                    hit_s2_q,
    input logic                                    close_s2,
    input logic      [NUM_HOSTS-1:0][WR_SEQ_W-1:0] alloc_seq_q,
    input logic      [NUM_HOSTS-1:0][WR_SEQ_W-1:0] retire_seq_q,
    input logic      [NUM_HOSTS-1:0][NUM_GROUPS-1:0] epoch_full
);

  function automatic seg_t without_stale(input seg_t seg);
    seg_t plain;
    plain       = seg;
    plain.stale = 1'b0;
    return plain;
  endfunction

  // ordered stream handshake
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tracker_ingress_seg_ready));

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assert property (@(posedge clk) disable iff (!rst_n)
      tracker_ingress_seg_ready[h] |-> ingress_tracker_seg_valid[h]);

    // a waiting segment may only gain its stale mark, at a link fall
    assert property (@(posedge clk) disable iff (!rst_n)
      ingress_tracker_seg_valid[h] && !tracker_ingress_seg_ready[h]
      |=> ingress_tracker_seg_valid[h] && (without_stale(
        ingress_tracker_seg[h]
    ) == without_stale(
        $past(ingress_tracker_seg[h])
    )) && (ingress_tracker_seg[h].stale || !$past(ingress_tracker_seg[h].stale)));

    // held reads leave only once released
    assert property (@(posedge clk) disable iff (!rst_n) held_pop[h] |-> held_head_ready[h]);
    assert property (@(posedge clk) disable iff (!rst_n) held_push[h] |-> read_s2 && hit_s2_q);

    // retire never runs ahead of allocation, nor trails it by more than the cap
    assert property (@(posedge clk) disable iff (!rst_n)
      WR_SEQ_W'(alloc_seq_q[h] - retire_seq_q[h]) <= WR_SEQ_W'(WR_CAP));

    // link falls with writes in flight, one point per host
    cover property (@(posedge clk) disable iff (!rst_n)
      link_up_q[h] && !host_link_up[h] && (alloc_seq_q[h] != retire_seq_q[h]));
  end

  // fifth flush waits for a free epoch
  logic [NUM_HOSTS-1:0] flush_waits_epoch;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      flush_waits_epoch[h] = ingress_tracker_seg_valid[h]
                          && (ingress_tracker_seg[h].op inside {SEG_FLUSH, SEG_SYNC})
                          && epoch_full[h][ingress_tracker_seg[h].group];
    end
  end

  fifth_flush_waits: cover property (@(posedge clk) disable iff (!rst_n) flush_waits_epoch != '0);

  // one ar push a cycle, a clean stage-2 read first
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(held_pop));
  assert property (@(posedge clk) disable iff (!rst_n) (read_s2 && !hit_s2_q) |-> (held_pop == '0));
  assert property (@(posedge clk) disable iff (!rst_n)
    (held_pop != '0) || (read_s2 && !hit_s2_q) |-> tracker_sched_ar_valid);

  // a ready held read keeps reads out of stage 2, so at two hosts it leaves by its third cycle
  assert property (@(posedge clk) disable iff (!rst_n) (release_ready != '0) |=> !read_s2);

  if (NUM_HOSTS == 2) begin : g_two_hosts
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      assert property (@(posedge clk) disable iff (!rst_n)
        release_ready[h] && !held_pop[h] ##1 release_ready[h] && !held_pop[h]
        |=> !release_ready[h] || held_pop[h]);
    end
  end

  // a stage-2 read takes a tracker already on the free list, never one whose free is still being written
  assert property (@(posedge clk) disable iff (!rst_n)
    read_s2 |-> (u_rd_pool.free_count_q > $countones(u_rd_pool.push_valid_q)));

  // flush path ops in stream order, never alongside a register op
  assert property (@(posedge clk) disable iff (!rst_n) !(tracker_flush_op_valid && tracker_regs_op_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
    close_s2 |-> tracker_flush_op_valid && (tracker_flush_op.op inside {SEG_FLUSH, SEG_SYNC}));

endmodule

bind gdv_wr_tracker gdv_wr_tracker_chk u_chk (.*);
