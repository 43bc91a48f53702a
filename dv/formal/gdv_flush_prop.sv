`include "gdv_prop_defs.svh"

module gdv_flush_prop
  import gdv_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 4
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic        [NUM_HOSTS-1:0]                                 host_link_up,
    input logic                                                        tracker_flush_op_valid,
    input flush_op_t                                                   tracker_flush_op,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 tracker_flush_grp_err_set,
    input logic        [NUM_HOSTS-1:0]                                 ingress_flush_clear_mark,
    input logic        [NUM_HOSTS-1:0][   GROUP_W-1:0]                 ingress_flush_clear_group,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_tracker_epoch_free,
    input logic        [NUM_HOSTS-1:0]                                 flush_route_rsp_valid,
    input reg_rsp_t    [NUM_HOSTS-1:0]                                 flush_route_rsp,
    input grp_state_t  [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_regs_grp_state,
    input logic        [NUM_HOSTS-1:0]                                 flush_outbound_rec_valid,
    input record_req_t [NUM_HOSTS-1:0]                                 flush_outbound_rec,
    input logic        [NUM_HOSTS-1:0]                                 outbound_flush_rec_ready,
    input logic                                                        op_valid_q,
    input flush_op_t                                                   op_q,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 ring_complete,
    input logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 ring_empty,
    input logic                                                        flush_drain_idle
);

  localparam int unsigned PENDING_W = $clog2(NUM_EPOCHS + 1);
  localparam int unsigned RUNS = 4;
  localparam int unsigned RUN_COUNT_W = $clog2(RUNS + 1);
  localparam int unsigned LANE_W = BLOCK_LSB - BEAT_LSB;
  localparam int unsigned WAIT_W = $clog2(PROGRESS_BOUND + 1);
  localparam int unsigned GRP_REG_W = 5;
  localparam int unsigned MARK_DEPTH = gdv_ingress_pkg::STREAM_DEPTH + 3;
  localparam int unsigned MARK_W = $clog2(MARK_DEPTH + 1);

  typedef struct packed {
    logic [FLUSH_SEQ_W-1:0] seq;
    logic [EPOCH_W-1:0]     epoch;
    logic                   sync;
    logic [RD_SLOT_W-1:0]   rd_slot;
    logic                   stale;
  } shadow_flush_t;

  // completions of one status in a row, not yet covered by a record
  typedef struct packed {
    logic                   err;
    logic [FLUSH_SEQ_W-1:0] last_seq;
  } status_run_t;

`ifdef FORMAL
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_first_q <= 1'b0;
  end

  always_comb assume (rst_n == !formal_first_q);

  // tags follow the sequence under a key that is free but fixed, so a record's tag names its flush
  logic [FLUSH_TAG_W-1:0] tag_key;

  always_ff @(posedge clk) begin
    tag_key <= tag_key;
  end
`endif

  function automatic logic [LANE_W-1:0] sync_lane(input int unsigned group);
    return LANE_W'((HREG_FLUSH_SYNC + REG_OFFSET_W'(4 * group)) >> 2);
  endfunction

  // a later than b, within half the sequence range
  function automatic logic seq_after(input logic [FLUSH_SEQ_W-1:0] a,
                                     input logic [FLUSH_SEQ_W-1:0] b);
    logic [FLUSH_SEQ_W-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[FLUSH_SEQ_W-1];
  endfunction

  // op as the flush unit registers it
  logic      op_seen_valid_q;
  flush_op_t op_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_seen_valid_q <= 1'b0;
      op_seen_q       <= '0;
    end else begin
      op_seen_valid_q <= tracker_flush_op_valid;
      op_seen_q       <= tracker_flush_op;
    end
  end

  `GDV_PROVE(inv_op_stage,
             (op_valid_q == op_seen_valid_q) && (!op_seen_valid_q || (op_q == op_seen_q)))

  `GDV_ASSUME(
      op_kind,
      !tracker_flush_op_valid || (tracker_flush_op.op inside {SEG_FLUSH, SEG_SYNC, SEG_GRP_WRITE}))

  logic [NUM_HOSTS-1:0] link_prev_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_shadow_host
    logic     [NUM_GROUPS-1:0][      MARK_W:0] mark_count_d;
    logic     [    MARK_W+1:0]                 marks_in_flight;
    logic     [    MARK_W+1:0]                 marks_held;
    logic     [NUM_GROUPS-1:0]                 sync_expect;
    logic                                      rsp_expect_q;
    reg_rsp_t                                  rsp_expect_q_data;
    logic     [NUM_GROUPS-1:0]                 complete_q;
    logic     [NUM_GROUPS-1:0][ RD_SLOT_W-1:0] sync_slot;
    logic     [NUM_GROUPS-1:0][REG_DATA_W-1:0] sync_data;

    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_shadow_group
      // tracker side of the epochs
      logic          [    EPOCH_W-1:0] tracker_current_q;
      logic          [  PENDING_W-1:0] tracker_pending_q;
      logic          [ NUM_EPOCHS-1:0] busy_q;
      logic          [ NUM_EPOCHS-1:0] err_q;
      logic                            grp_err_set_q;
      logic          [ NUM_EPOCHS-1:0] closed;
      logic          [ NUM_EPOCHS-1:0] current;
      logic          [ NUM_EPOCHS-1:0] freed_q;
      logic          [    EPOCH_W-1:0] oldest;
      logic                            close;

      // pending flushes as the ring holds them
      shadow_flush_t [ NUM_EPOCHS-1:0] ring_q;
      logic          [  PENDING_W-1:0] count_q;
      logic          [FLUSH_SEQ_W-1:0] seq_next_q;
      logic          [FLUSH_SEQ_W-1:0] seq_done_q;
      shadow_flush_t                   head;
      logic                            head_stale;
      logic                            insert;
      shadow_flush_t [ NUM_EPOCHS-1:0] ring_d;
      logic          [  PENDING_W-1:0] count_d;
      shadow_flush_t                   insert_flush;
      logic                            slot_free;

      // group error with its ordered clear
      logic                            grp_err_q;
      logic                            clear_pending_q;
      logic          [FLUSH_SEQ_W-1:0] clear_seq_q;
      logic                            err_after_clear_q;
      logic                            clear_request;
      logic                            grp_err_d;
      logic                            clear_pending_d;
      logic          [FLUSH_SEQ_W-1:0] clear_seq_d;
      logic                            err_after_d;
      logic                            clear_apply;
      logic                            status_err;

      // records
      status_run_t   [       RUNS-1:0] run_q;
      logic          [RUN_COUNT_W-1:0] run_count_q;
      status_run_t   [       RUNS-1:0] run_d;
      logic          [RUN_COUNT_W-1:0] run_count;
      logic          [FLUSH_SEQ_W-1:0] covered_seq_q;
      logic          [FLUSH_SEQ_W-1:0] covered_d;
      logic                            record_taken;
      logic                            batch_join;
      logic          [     WAIT_W-1:0] wait_q;
      logic                            head_idle;

      // tag each flush carried, by sequence number
      logic          [FLUSH_TAG_W-1:0] record_tag_expect;
      logic          [FLUSH_TAG_W-1:0] slot_tag_expect   [NUM_EPOCHS];
      logic          [FLUSH_TAG_W-1:0] batch_tag_expect;
      logic          [FLUSH_TAG_W-1:0] closed_tag_expect;

`ifdef FORMAL
      assign record_tag_expect = flush_outbound_rec[h].seq ^ tag_key;
      assign batch_tag_expect  = g_host[h].g_group[g].u_batch.batch_q.seq ^ tag_key;
      assign closed_tag_expect = g_host[h].g_group[g].u_batch.record_q.seq ^ tag_key;

      for (genvar k = 0; k < NUM_EPOCHS; k++) begin : g_slot_tag
        assign slot_tag_expect[k] = ring_q[k].seq ^ tag_key;
      end
`else
      logic [FLUSH_TAG_W-1:0] tag_table[2**FLUSH_SEQ_W];

      always_ff @(posedge clk) begin
        if (insert) begin
          tag_table[insert_flush.seq] <= op_seen_q.tag;
        end
      end

      assign record_tag_expect = tag_table[flush_outbound_rec[h].seq];
      assign batch_tag_expect  = tag_table[g_host[h].g_group[g].u_batch.batch_q.seq];
      assign closed_tag_expect = tag_table[g_host[h].g_group[g].u_batch.record_q.seq];

      for (genvar k = 0; k < NUM_EPOCHS; k++) begin : g_slot_tag
        assign slot_tag_expect[k] = tag_table[ring_q[k].seq];
      end
`endif

      // tracker epoch state, as its contract allows it to move
      assign oldest = tracker_current_q - EPOCH_W'(tracker_pending_q);
      assign close = tracker_flush_op_valid && (tracker_flush_op.host == HOST_W'(h))
                  && (tracker_flush_op.group == GROUP_W'(g))
                  && (tracker_flush_op.op inside {SEG_FLUSH, SEG_SYNC});

      for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_shadow_epoch
        logic [EPOCH_W-1:0] age;

        assign age        = tracker_current_q - EPOCH_W'(e) - 1'b1;
        assign closed[e]  = PENDING_W'(age) < tracker_pending_q;
        assign current[e] = (tracker_current_q == EPOCH_W'(e)) && !closed[e];

        `GDV_ASSUME(idle_epoch_clear,
                    closed[e] || current[e]
                    || (!tracker_flush_epoch_busy[h][g][e] && !tracker_flush_epoch_err[h][g][e]))
        `GDV_ASSUME(closed_epoch_drains,
                    !closed[e] || busy_q[e] || !tracker_flush_epoch_busy[h][g][e])
        `GDV_ASSUME(err_on_retire,
                    err_q[e] || !tracker_flush_epoch_err[h][g][e] || (busy_q[e] && grp_err_set_q))
        `GDV_ASSUME(err_until_free,
                    freed_q[e] || !err_q[e] || tracker_flush_epoch_err[h][g][e]
                    || !(closed[e] || current[e]))
        `GDV_ASSUME(err_cleared_by_free, !freed_q[e] || !tracker_flush_epoch_err[h][g][e])
      end

      `GDV_ASSUME(grp_err_from_retire,
                  !tracker_flush_grp_err_set[h][g] || (tracker_flush_epoch_busy[h][g] != '0))
      `GDV_ASSUME(grp_err_marks_epoch,
                  !grp_err_set_q || ((tracker_flush_epoch_err[h][g] & busy_q) != '0))
      `GDV_ASSUME(close_room, !close || (tracker_pending_q < PENDING_W'(NUM_EPOCHS)))
      `GDV_ASSUME(close_current, !close || (tracker_flush_op.epoch == tracker_current_q))
`ifdef FORMAL
      `GDV_ASSUME(tag_names_flush,
                  !close || (tracker_flush_op.tag == ((seq_next_q + FLUSH_SEQ_W'(1)
                  + FLUSH_SEQ_W'(insert)) ^ tag_key)))
`endif

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tracker_current_q <= '0;
          tracker_pending_q <= '0;
          busy_q            <= '0;
          err_q             <= '0;
          grp_err_set_q     <= 1'b0;
          freed_q           <= '0;
        end else begin
          freed_q <= flush_tracker_epoch_free[h][g] ? (NUM_EPOCHS'(1) << oldest) : '0;
          tracker_current_q <= tracker_current_q + EPOCH_W'(close);
          tracker_pending_q <= tracker_pending_q + PENDING_W'(close)
                             - PENDING_W'(flush_tracker_epoch_free[h][g]);
          busy_q <= tracker_flush_epoch_busy[h][g];
          err_q <= tracker_flush_epoch_err[h][g];
          grp_err_set_q <= tracker_flush_grp_err_set[h][g];
        end
      end

      // ring mirror
      assign insert = op_seen_valid_q && (op_seen_q.host == HOST_W'(h)) && (op_seen_q.group == GROUP_W'(g))
                   && (op_seen_q.op inside {SEG_FLUSH, SEG_SYNC});
      assign insert_flush.seq = seq_next_q + 1'b1;
      assign insert_flush.epoch = op_seen_q.epoch;
      assign insert_flush.sync = (op_seen_q.op == SEG_SYNC);
      assign insert_flush.rd_slot = op_seen_q.rd_slot;
      assign insert_flush.stale = op_seen_q.stale || !host_link_up[h];
      assign head = ring_q[0];
      assign head_stale = head.stale || !host_link_up[h];

      always_comb begin
        slot_free = 1'b1;
        for (int unsigned k = 0; k < NUM_EPOCHS; k++) begin
          if ((PENDING_W'(k) < count_q) && (ring_q[k].epoch == op_seen_q.epoch)) begin
            slot_free = 1'b0;
          end
        end
      end

      always_comb begin
        ring_d  = ring_q;
        count_d = count_q;
        if (!host_link_up[h]) begin
          for (int unsigned k = 0; k < NUM_EPOCHS; k++) begin
            ring_d[k].stale = 1'b1;
          end
        end
        if (ring_complete[h][g]) begin
          for (int unsigned k = 0; k + 1 < NUM_EPOCHS; k++) begin
            ring_d[k] = ring_d[k+1];
          end
          count_d = count_d - 1'b1;
        end
        if (insert) begin
          ring_d[count_d] = insert_flush;
          count_d         = count_d + 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_q     <= '0;
          count_q    <= '0;
          seq_next_q <= '0;
          seq_done_q <= '0;
        end else begin
          ring_q  <= ring_d;
          count_q <= count_d;
          if (insert) begin
            seq_next_q <= insert_flush.seq;
          end
          if (ring_complete[h][g]) begin
            seq_done_q <= head.seq;
          end
        end
      end

      // marked clears of the group, oldest first, each with an error seen since its mark
      logic          [ MARK_DEPTH-1:0] mark_err_q;
      logic          [     MARK_W-1:0] mark_count_q;
      logic          [ MARK_DEPTH-1:0] mark_err_d;
      logic                            mark_arrive;
      logic                            mark_leave;
      logic                            clear_mark_err;
      logic                            clear_present;

      assign mark_arrive = ingress_flush_clear_mark[h] && (ingress_flush_clear_group[h] == GROUP_W'(g));
      assign mark_leave = clear_request && (mark_count_q != '0);
      assign clear_mark_err = mark_leave && mark_err_q[0];

      always_comb begin
        mark_err_d         = mark_err_q;
        mark_count_d[g]    = (MARK_W + 1)'(mark_count_q);
        if (mark_leave) begin
          mark_err_d      = mark_err_d >> 1;
          mark_count_d[g] = mark_count_d[g] - 1'b1;
        end
        if (mark_arrive) begin
          mark_count_d[g] = mark_count_d[g] + 1'b1;
        end
        if (tracker_flush_grp_err_set[h][g]) begin
          mark_err_d = MARK_DEPTH'((1 << mark_count_d[g]) - 1);
        end
        if (!host_link_up[h]) begin
          mark_err_d      = '0;
          mark_count_d[g] = '0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mark_err_q   <= '0;
          mark_count_q <= '0;
        end else begin
          mark_err_q   <= mark_err_d;
          mark_count_q <= MARK_W'(mark_count_d[g]);
        end
      end

      // a clear leaves stage 2 only after its mark, and stale while the link is down
      assign clear_present = tracker_flush_op_valid && (tracker_flush_op.op == SEG_GRP_WRITE)
                          && (tracker_flush_op.host == HOST_W'(h)) && (tracker_flush_op.group == GROUP_W'(g))
                          && !tracker_flush_op.stale
                          && (tracker_flush_op.reg_offset[GRP_REG_W-1:0] == HREG_GRP_ERR[GRP_REG_W-1:0])
                          && tracker_flush_op.reg_wdata[0];

      `GDV_ASSUME(clear_after_mark, !clear_present || (mark_count_d[g] != '0))

      // the unit drops its marks a cycle after the fall, when the shadow is already empty
      `GDV_PROVE(inv_mark_state,
                 (link_prev_q[h] && (g_mark[h].u_mark.count_q[g] == mark_count_q)
                  && (mark_err_q == MARK_DEPTH'((1 << g_mark[h].u_mark.hit_q[g]) - 1))
                  && (g_mark[h].u_mark.hit_q[g] <= mark_count_q))
                 || (!link_prev_q[h] && (mark_count_q == '0) && (mark_err_q == '0)))

      // group error: a clear waits for the first flush requested after it, and a later clear while one is
      // pending counts only if no flush came between the two
      assign clear_request = op_seen_valid_q && (op_seen_q.op == SEG_GRP_WRITE) && (op_seen_q.host == HOST_W'(h))
                          && (op_seen_q.group == GROUP_W'(g)) && !op_seen_q.stale && host_link_up[h]
                          && (op_seen_q.reg_offset[GRP_REG_W-1:0] == HREG_GRP_ERR[GRP_REG_W-1:0])
                          && op_seen_q.reg_wdata[0];
      assign clear_apply = clear_pending_q
                        && ((ring_complete[h][g] && (head.seq == clear_seq_q)) || (count_q == '0));
      assign status_err = tracker_flush_epoch_err[h][g][head.epoch]
                       || (clear_apply ? err_after_clear_q : grp_err_q);

      always_comb begin
        grp_err_d       = clear_apply ? err_after_clear_q : grp_err_q;
        clear_pending_d = clear_pending_q && !clear_apply;
        err_after_d     = err_after_clear_q && !clear_apply;
        clear_seq_d     = clear_seq_q;
        if (clear_request) begin
          if (count_q == '0) begin
            grp_err_d       = clear_mark_err;
            clear_pending_d = 1'b0;
          end else if (!clear_pending_d) begin
            clear_pending_d = 1'b1;
            err_after_d     = clear_mark_err;
            clear_seq_d     = seq_next_q + 1'b1;
          end else if (clear_seq_q == seq_next_q + 1'b1) begin
            err_after_d = clear_mark_err;
          end
        end
        if (tracker_flush_grp_err_set[h][g]) begin
          grp_err_d   = 1'b1;
          err_after_d = err_after_d || clear_pending_d;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grp_err_q         <= 1'b0;
          clear_pending_q   <= 1'b0;
          clear_seq_q       <= '0;
          err_after_clear_q <= 1'b0;
        end else begin
          grp_err_q         <= grp_err_d;
          clear_pending_q   <= clear_pending_d;
          clear_seq_q       <= clear_seq_d;
          err_after_clear_q <= err_after_d;
        end
      end

      // status runs of batched completions, a run leaving once a record covers it
      assign batch_join = ring_complete[h][g] && !head.sync && !head_stale;
      assign record_taken = flush_outbound_rec_valid[h] && outbound_flush_rec_ready[h]
                         && (flush_outbound_rec[h].group == GROUP_W'(g));

      always_comb begin
        run_d     = run_q;
        run_count = run_count_q;
        covered_d = record_taken ? flush_outbound_rec[h].seq : covered_seq_q;
        if ((run_count != '0) && (covered_d == run_d[0].last_seq)) begin
          for (int unsigned k = 0; k + 1 < RUNS; k++) begin
            run_d[k] = run_d[k+1];
          end
          run_count = run_count - 1'b1;
        end
        if (batch_join) begin
          if (run_count == '0) begin
            run_d[0]  = '{err: status_err, last_seq: head.seq};
            run_count = RUN_COUNT_W'(1);
            covered_d = head.seq - 1'b1;
          end else if (run_d[run_count-1'b1].err == status_err) begin
            run_d[run_count-1'b1].last_seq = head.seq;
          end else begin
            run_d[run_count] = '{err: status_err, last_seq: head.seq};
            run_count        = run_count + 1'b1;
          end
        end
        if (!host_link_up[h]) begin
          run_count = '0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run_q         <= '0;
          run_count_q   <= '0;
          covered_seq_q <= '0;
        end else begin
          run_q         <= run_d;
          run_count_q   <= run_count;
          covered_seq_q <= covered_d;
        end
      end

      // progress with the epoch idle and the outbound port ready
      assign head_idle = (count_q != '0) && !tracker_flush_epoch_busy[h][g][head.epoch]
                      && (outbound_flush_rec_ready == '1);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= '0;
        end else if (head_idle && !ring_complete[h][g]) begin
          wait_q <= wait_q + 1'b1;
        end else begin
          wait_q <= '0;
        end
      end

      assign sync_expect[g] = ring_complete[h][g] && head.sync && !head_stale;
      assign sync_slot[g]   = head.rd_slot;
      assign sync_data[g]   = {8'h00, status_err ? FLUSH_ERROR : FLUSH_OK, head.seq};

      // order, sequence and epoch
      `GDV_PROVE(complete_pending, !ring_complete[h][g] || (count_q != '0))
      `GDV_PROVE(complete_idle, !ring_complete[h][g] || !tracker_flush_epoch_busy[h][g][head.epoch])
      `GDV_PROVE(epoch_free_pulse, flush_tracker_epoch_free[h][g] == complete_q[g])
      `GDV_PROVE(insert_room, !insert || slot_free)
      `GDV_PROVE(seq_assigned, flush_regs_grp_state[h][g].seq_next == seq_next_q)
      `GDV_PROVE(seq_completed, flush_regs_grp_state[h][g].seq_done == seq_done_q)
      `GDV_PROVE(grp_err_value, flush_regs_grp_state[h][g].err == grp_err_q)

      // records in order, one status each
      `GDV_PROVE(record_covers_run,
                 !record_taken || ((run_count_q != '0)
                 && (flush_outbound_rec[h].status == (run_q[0].err ? FLUSH_ERROR : FLUSH_OK))
                 && !seq_after(
                 flush_outbound_rec[h].seq, run_q[0].last_seq) && seq_after(
                 flush_outbound_rec[h].seq, covered_seq_q)))
      `GDV_PROVE(record_tag,
                 !record_taken || (flush_outbound_rec[h].tag == record_tag_expect))
      `GDV_PROVE(run_room,
                 !batch_join || (run_count_q < RUN_COUNT_W'(RUNS)) || (run_q[run_count_q-1'b1].err == status_err))
      `GDV_PROVE(head_progress, wait_q < WAIT_W'(PROGRESS_BOUND))

      // ring state against the shadow, which the induction needs
      logic [EPOCH_W-1:0] ring_head;
      logic               ring_order;

      assign ring_head = g_host[h].g_group[g].u_ring.head_q;

      always_comb begin
        ring_order = 1'b1;
        for (int unsigned k = 0; k < NUM_EPOCHS; k++) begin
          if ((PENDING_W'(k) < count_q) && ((ring_q[k].epoch != ring_head + EPOCH_W'(k))
              || (ring_q[k].seq != seq_done_q + FLUSH_SEQ_W'(k + 1)))) begin
            ring_order = 1'b0;
          end
        end
      end

      `GDV_PROVE(
          inv_counts,
          (count_q <= PENDING_W'(NUM_EPOCHS)) && (tracker_pending_q <= PENDING_W'(NUM_EPOCHS)))
      `GDV_PROVE(inv_ring_order, ring_order && (seq_next_q == seq_done_q + FLUSH_SEQ_W'(count_q)))
      `GDV_PROVE(inv_ring_head,
                 ring_head == tracker_current_q - EPOCH_W'(count_q) - EPOCH_W'(insert))
      `GDV_PROVE(inv_pending,
                 tracker_pending_q == count_q + PENDING_W'(insert) + PENDING_W'(complete_q[g]))
      `GDV_PROVE(inv_insert_epoch, !insert || (op_seen_q.epoch == tracker_current_q - 1'b1))
      `GDV_PROVE(inv_clear_state,
                 (g_host[h].g_group[g].u_ring.grp_err_q == grp_err_q)
                 && (g_host[h].g_group[g].u_ring.clear_pending_q == clear_pending_q)
                 && (g_host[h].g_group[g].u_ring.err_after_clear_q == err_after_clear_q)
                 && (!clear_pending_q || (g_host[h].g_group[g].u_ring.clear_seq_q == clear_seq_q)))
      `GDV_PROVE(inv_record_tags,
                 (!g_host[h].g_group[g].u_batch.open_q
                  || (g_host[h].g_group[g].u_batch.batch_q.tag == batch_tag_expect))
                 && (!g_host[h].g_group[g].u_batch.record_valid_q
                     || (g_host[h].g_group[g].u_batch.record_q.tag == closed_tag_expect))
                 && (!flush_outbound_rec_valid[h] || (flush_outbound_rec[h].group != GROUP_W'(g))
                     || (flush_outbound_rec[h].tag == record_tag_expect)))
      `GDV_PROVE(inv_clear_head,
                 g_host[h].g_group[g].u_ring.clear_at_head_q
                 == (clear_pending_q && (clear_seq_q == seq_done_q + 1'b1)))
      `GDV_PROVE(inv_clear_ahead, !clear_pending_q || seq_after(clear_seq_q, seq_done_q))

      for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_shadow_slot
        logic          [EPOCH_W-1:0] age;
        logic                        held;
        shadow_flush_t               flush;

        assign age   = EPOCH_W'(e) - ring_head;
        assign held  = PENDING_W'(age) < count_q;
        assign flush = ring_q[age];

        `GDV_PROVE(inv_slot_valid, g_host[h].g_group[g].u_ring.valid_q[e] == held)
        `GDV_PROVE(inv_slot_entry,
                   !held || ((g_host[h].g_group[g].u_ring.entry_q[e].sync == flush.sync)
                   && (g_host[h].g_group[g].u_ring.entry_q[e].rd_slot == flush.rd_slot)
                   && (g_host[h].g_group[g].u_ring.entry_q[e].tag == slot_tag_expect[age])
                   && (g_host[h].g_group[g].u_ring.stale_q[e] == flush.stale)))
      end
    end

    // marked clears of the host fit the stream and the pipeline behind it
    always_comb begin
      marks_in_flight = '0;
      marks_held      = '0;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        marks_in_flight = marks_in_flight + (MARK_W + 2)'(mark_count_d[g]);
        marks_held      = marks_held + (MARK_W + 2)'(g_mark[h].u_mark.count_q[g]);
      end
    end

    // a mark follows a w beat taken with the link served, so the link was up a cycle before it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_prev_q[h] <= 1'b0;
      end else begin
        link_prev_q[h] <= host_link_up[h];
      end
    end

    `GDV_ASSUME(mark_room, marks_in_flight <= (MARK_W + 2)'(MARK_DEPTH))
    `GDV_ASSUME(mark_after_fall, !ingress_flush_clear_mark[h] || link_prev_q[h])
    `GDV_PROVE(inv_mark_link, g_mark[h].u_mark.link_q == link_prev_q[h])
    `GDV_PROVE(mark_bound, !link_prev_q[h] || (marks_held <= (MARK_W + 2)'(MARK_DEPTH)))

    // flush_sync answers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        complete_q        <= '0;
        rsp_expect_q      <= 1'b0;
        rsp_expect_q_data <= '0;
      end else begin
        complete_q   <= ring_complete[h];
        rsp_expect_q <= (sync_expect != '0);
        for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
          if (sync_expect[g]) begin
            rsp_expect_q_data.slot <= sync_slot[g];
            rsp_expect_q_data.data <= sync_data[g];
            rsp_expect_q_data.lane <= sync_lane(g);
          end
        end
      end
    end

    `GDV_PROVE(sync_one_per_cycle, (sync_expect & (sync_expect - 1'b1)) == '0)
    `GDV_PROVE(sync_answer, flush_route_rsp_valid[h] == (rsp_expect_q && host_link_up[h]))
    `GDV_PROVE(sync_answer_fields,
               !flush_route_rsp_valid[h] || ((flush_route_rsp[h].slot == rsp_expect_q_data.slot)
               && (flush_route_rsp[h].data == rsp_expect_q_data.data)
               && (flush_route_rsp[h].lane == rsp_expect_q_data.lane) && (flush_route_rsp[h].resp == RESP_OKAY)))
  end

  // an idle flag means every ring is empty and every assigned sequence completed
  logic flushes_done;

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

  `GDV_PROVE(idle_done, !flush_drain_idle || (flushes_done && (ring_empty == '1)))

endmodule

bind gdv_flush gdv_flush_prop u_prop (.*);
