module gdv_flush_chk
  import gdv_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic        [NUM_HOSTS-1:0]                 host_link_up,
    input logic                                        tracker_flush_op_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the checker reads only the routing fields of the op
    input flush_op_t                                   tracker_flush_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0] tracker_flush_grp_err_set,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0] flush_tracker_epoch_free,
    input logic        [NUM_HOSTS-1:0]                 flush_route_rsp_valid,
    input grp_state_t  [NUM_HOSTS-1:0][NUM_GROUPS-1:0] flush_regs_grp_state,
    input logic        [NUM_HOSTS-1:0]                 flush_outbound_rec_valid,
    input record_req_t [NUM_HOSTS-1:0]                 flush_outbound_rec,
    input logic        [NUM_HOSTS-1:0]                 outbound_flush_rec_ready,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0] ring_complete,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][FLUSH_SEQ_W-1:0] ring_complete_seq,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0] batch_take,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0] batch_join,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0] batch_stall,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0] batch_record_valid
);

  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][EPOCH_W:0] pending_q;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][EPOCH_W-1:0] tail_q;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0] op_ring;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        op_ring[h][g] = tracker_flush_op_valid
                     && (tracker_flush_op.op inside {SEG_FLUSH, SEG_SYNC})
                     && (tracker_flush_op.host == HOST_W'(h))
                     && (tracker_flush_op.group == GROUP_W'(g));
      end
    end
  end

  // flushes handed over and not yet released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      tail_q    <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (op_ring[h][g] != flush_tracker_epoch_free[h][g]) begin
            pending_q[h][g] <= op_ring[h][g] ? pending_q[h][g] + 1'b1 : pending_q[h][g] - 1'b1;
          end
          if (op_ring[h][g]) begin
            tail_q[h][g] <= tail_q[h][g] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    // record request held until taken, unless the link drops
    assert property (@(posedge clk) disable iff (!rst_n)
      flush_outbound_rec_valid[h] && !outbound_flush_rec_ready[h] && host_link_up[h]
      |=> flush_outbound_rec_valid[h] || !host_link_up[h]);
    assert property (@(posedge clk) disable iff (!rst_n)
      flush_outbound_rec_valid[h] && !outbound_flush_rec_ready[h] && host_link_up[h]
      ##1 flush_outbound_rec_valid[h] |-> $stable(
        flush_outbound_rec[h]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
      flush_route_rsp_valid[h] |-> host_link_up[h]);

    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      // the ring never overflows and each op lands at its tail
      assert property (@(posedge clk) disable iff (!rst_n)
        pending_q[h][g] <= (EPOCH_W + 1)'(NUM_EPOCHS));
      assert property (@(posedge clk) disable iff (!rst_n)
        op_ring[h][g] |-> (pending_q[h][g] < (EPOCH_W + 1)'(NUM_EPOCHS))
                          || flush_tracker_epoch_free[h][g]);
      assert property (@(posedge clk) disable iff (!rst_n)
        op_ring[h][g] |-> tracker_flush_op.epoch == tail_q[h][g]);
      assert property (@(posedge clk) disable iff (!rst_n)
        flush_tracker_epoch_free[h][g] |-> pending_q[h][g] != '0);
      assert property (@(posedge clk) disable iff (!rst_n)
        ring_complete[h][g] |=> flush_tracker_epoch_free[h][g]);

      // completions never pass assignments
      assert property (@(posedge clk) disable iff (!rst_n)
        FLUSH_SEQ_W'(flush_regs_grp_state[h][g].seq_next - flush_regs_grp_state[h][g].seq_done)
          <= FLUSH_SEQ_W'(NUM_EPOCHS));

      // sticky error, set wins
      assert property (@(posedge clk) disable iff (!rst_n)
        tracker_flush_grp_err_set[h][g] |=> flush_regs_grp_state[h][g].err);

      assert property (@(posedge clk) disable iff (!rst_n)
        batch_take[h][g] |-> batch_record_valid[h][g]);

      // nothing joins a batch that holds the ring head
      assert property (@(posedge clk) disable iff (!rst_n) batch_join[h][g] |-> !batch_stall[h][g]);
    end
  end

  // sequence 0 is only assigned after the count wraps
  logic seq_wrap_complete;

  always_comb begin
    seq_wrap_complete = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        seq_wrap_complete = seq_wrap_complete || (ring_complete[h][g] && (ring_complete_seq[h][g] == '0));
      end
    end
  end

  flush_seq_wrap: cover property (@(posedge clk) disable iff (!rst_n) seq_wrap_complete);

endmodule

bind gdv_flush gdv_flush_chk u_chk (.*);
