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
    input logic        [NUM_HOSTS-1:0]                 ingress_flush_clear_mark,
    input logic        [NUM_HOSTS-1:0][GROUP_W-1:0]    ingress_flush_clear_group,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0] ring_clear,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0] ring_empty,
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

  // marked clears of each host in mark order, with an error seen since the mark, and one spare
  // entry so that an overrun shows
  localparam int unsigned MARK_DEPTH = gdv_ingress_pkg::STREAM_DEPTH + 3;
  localparam int unsigned MARK_COUNT_W = $clog2(MARK_DEPTH + 2);

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic               err;
  } mark_t;

  mark_t [NUM_HOSTS-1:0][MARK_DEPTH:0]            marks_q;
  logic  [NUM_HOSTS-1:0][MARK_COUNT_W-1:0]        marks_count_q;
  logic  [NUM_HOSTS-1:0]                          mark_take;
  logic  [NUM_HOSTS-1:0]                          mark_take_err;
  logic  [NUM_HOSTS-1:0][NUM_GROUPS-1:0]          owed_q;
  logic  [NUM_HOSTS-1:0][NUM_GROUPS-1:0]          recorded_q;
  logic  [NUM_HOSTS-1:0][NUM_GROUPS-1:0]          survive_q;
  logic  [NUM_HOSTS-1:0][NUM_GROUPS-1:0]          survive_apply;
  logic  [NUM_HOSTS-1:0][NUM_GROUPS-1:0]          survive_apply_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_mark
    assign mark_take[h]     = (ring_clear[h] != '0) && (marks_count_q[h] != '0);
    assign mark_take_err[h] = mark_take[h] && marks_q[h][0].err;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        marks_q[h]       <= '0;
        marks_count_q[h] <= '0;
      end else if (!host_link_up[h]) begin
        marks_count_q[h] <= '0;
      end else begin
        mark_t [MARK_DEPTH:0]    marks;
        logic [MARK_COUNT_W-1:0] count;
        marks = marks_q[h];
        count = marks_count_q[h];
        if (mark_take[h]) begin
          for (int i = 0; i < MARK_DEPTH; i++) begin
            marks[i] = marks[i+1];
          end
          count = count - 1'b1;
        end
        if (ingress_flush_clear_mark[h] && (count <= MARK_COUNT_W'(MARK_DEPTH))) begin
          marks[count] = '{group: ingress_flush_clear_group[h], err: 1'b0};
          count        = count + 1'b1;
        end
        for (int i = 0; i <= MARK_DEPTH; i++) begin
          if ((MARK_COUNT_W'(i) < count) && tracker_flush_grp_err_set[h][marks[i].group]) begin
            marks[i].err = 1'b1;
          end
        end
        marks_q[h]       <= marks;
        marks_count_q[h] <= count;
      end
    end

    // no more clears in flight than the stream and the pipeline behind it can hold
    mark_bound: assert property (@(posedge clk) disable iff (!rst_n)
      marks_count_q[h] <= MARK_COUNT_W'(MARK_DEPTH));

    // clears are recorded in mark order
    mark_order: assert property (@(posedge clk) disable iff (!rst_n)
      mark_take[h] |-> ring_clear[h][marks_q[h][0].group]);

    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      // owed: an error arrived at or after the w beat of the last clear recorded
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_q[h][g]          <= 1'b0;
          recorded_q[h][g]      <= 1'b0;
          survive_q[h][g]       <= 1'b0;
          survive_apply_q[h][g] <= 1'b0;
        end else begin
          if (ring_clear[h][g]) begin
            owed_q[h][g]     <= mark_take_err[h] || tracker_flush_grp_err_set[h][g];
            recorded_q[h][g] <= 1'b1;
            survive_q[h][g]  <= mark_take_err[h];
          end else if (tracker_flush_grp_err_set[h][g] && recorded_q[h][g]) begin
            owed_q[h][g] <= 1'b1;
          end
          survive_apply_q[h][g] <= survive_apply[h][g];
        end
      end

      // An applied clear was recorded no later than the last one, so it was marked no later
      // either, and an error owed to the last clear is owed to it too.
      clear_keeps_later_error: assert property (@(posedge clk) disable iff (!rst_n)
        $fell(flush_regs_grp_state[h][g].err) |-> !owed_q[h][g]);

      assign survive_apply[h][g] = (ring_clear[h][g] && mark_take_err[h] && ring_empty[h][g])
                                || (survive_q[h][g] && gdv_flush.g_host[h].g_group[g].u_ring.clear_apply);

      clear_survives: cover property (@(posedge clk) disable iff (!rst_n)
        survive_apply_q[h][g] && flush_regs_grp_state[h][g].err);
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
