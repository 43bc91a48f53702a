module gdv_flush_ring
  import gdv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   link_up,
    input  logic                   insert_valid,
    input  logic                   insert_sync,
    input  logic [    EPOCH_W-1:0] insert_epoch,
    input  logic [FLUSH_TAG_W-1:0] insert_tag,
    input  logic [  RD_SLOT_W-1:0] insert_rd_slot,
    input  logic                   insert_stale,
    input  logic                   clear_valid,
    input  logic                   clear_err,
    input  logic [ NUM_EPOCHS-1:0] epoch_busy,
    input  logic [ NUM_EPOCHS-1:0] epoch_err,
    input  logic                   grp_err_set,
    input  logic                   sync_grant,
    input  logic                   batch_stall,
    output logic                   head_sync_ready,
    output logic                   head_err,
    output logic                   complete,
    output logic                   complete_join,
    output logic [FLUSH_TAG_W-1:0] complete_tag,
    output logic [FLUSH_SEQ_W-1:0] complete_seq,
    output logic [  RD_SLOT_W-1:0] complete_rd_slot,
    output logic                   grp_err,
    output logic [FLUSH_SEQ_W-1:0] seq_next,
    output logic [FLUSH_SEQ_W-1:0] seq_done,
    output logic                   empty
);

  typedef struct packed {
    logic                   sync;
    logic [FLUSH_TAG_W-1:0] tag;
    logic [RD_SLOT_W-1:0]   rd_slot;
  } ring_entry_t;

  ring_entry_t [ NUM_EPOCHS-1:0] entry_q;
  logic        [ NUM_EPOCHS-1:0] valid_q;
  logic        [ NUM_EPOCHS-1:0] stale_q;
  logic        [    EPOCH_W-1:0] head_q;
  logic        [FLUSH_SEQ_W-1:0] seq_next_q;
  logic        [FLUSH_SEQ_W-1:0] seq_done_q;

  logic                          head_ready_q;
  logic                          head_stale_q;
  logic                          head_epoch_err_q;
  ring_entry_t                   head_entry_q;
  logic        [FLUSH_SEQ_W-1:0] head_seq_q;

  logic                          grp_err_q;
  logic                          clear_pending_q;
  logic        [FLUSH_SEQ_W-1:0] clear_seq_q;
  logic                          err_after_clear_q;
  logic                          clear_at_head_q;

  logic                          head_stale;
  logic                          head_needs_port;
  logic                          head_needs_batch;
  logic        [FLUSH_SEQ_W-1:0] head_seq;
  logic                          clear_at_head;
  logic                          ring_empty;
  logic        [    EPOCH_W-1:0] head_after;
  logic                          ready_at_head;
  logic                          ready_at_after;
  logic                          stale_at_head;
  logic                          stale_at_after;

  logic                          clear_apply;
  logic                          grp_err_applied;
  logic                          pending_applied;
  logic                          err_after_applied;
  logic                          grp_err_d;
  logic                          clear_pending_d;
  logic        [FLUSH_SEQ_W-1:0] clear_seq_d;
  logic                          err_after_clear_d;
  logic                          clear_seq_en;
  logic        [FLUSH_SEQ_W-1:0] head_seq_after;
  logic        [FLUSH_SEQ_W-1:0] clear_seq_new;
  logic                          old_at_head;
  logic                          old_after_head;
  logic                          new_at_head;
  logic                          new_after_head;
  logic                          clear_at_head_d;

  // head state for the next cycle, taken from the flops of both possible heads so that complete
  // only selects. A flush therefore completes one cycle after its epoch goes idle. Busy and the
  // epoch error settle together, so the registered error is the one seen at completion.
  assign head_after     = head_q + 1'b1;
  assign ready_at_head  = valid_q[head_q] && !epoch_busy[head_q];
  assign ready_at_after = valid_q[head_after] && !epoch_busy[head_after];
  assign stale_at_head  = stale_q[head_q] || !link_up;
  assign stale_at_after = stale_q[head_after] || !link_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready_q     <= 1'b0;
      head_stale_q     <= 1'b0;
      head_epoch_err_q <= 1'b0;
      head_seq_q       <= FLUSH_SEQ_W'(1);
    end else begin
      head_ready_q     <= complete ? ready_at_after : ready_at_head;
      head_stale_q     <= complete ? stale_at_after : stale_at_head;
      head_epoch_err_q <= complete ? epoch_err[head_after] : epoch_err[head_q];
      head_seq_q       <= complete ? head_seq_after : head_seq;
    end
  end

  always_ff @(posedge clk) begin
    head_entry_q <= complete ? entry_q[head_after] : entry_q[head_q];
  end

  // ring head
  assign head_seq         = seq_done_q + 1'b1;
  // the stale mark lags the link by a cycle. A flush completed in the first cycle of a link-down
  // still gets no record or answer, because the batch and the response port drop it then.
  assign head_stale       = head_stale_q;
  assign head_needs_port  = head_entry_q.sync && !head_stale;
  assign head_needs_batch = !head_entry_q.sync && !head_stale;
  assign ring_empty       = (valid_q == '0);

  // a clear recorded with this sequence is applied just before it completes.
  // the match is registered because head_err feeds the batch close logic.
  assign clear_at_head    = clear_at_head_q;
  assign head_err         = head_epoch_err_q || (clear_at_head ? err_after_clear_q : grp_err_q);

  assign head_sync_ready  = head_ready_q && head_needs_port;
  assign complete_join    = head_ready_q && head_needs_batch && !batch_stall;
  assign complete         = head_ready_q && (!head_needs_port || sync_grant) && !(head_needs_batch && batch_stall);

  assign complete_tag     = head_entry_q.tag;
  assign complete_seq     = head_seq_q;
  assign complete_rd_slot = head_entry_q.rd_slot;

  // entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q  <= '0;
    end else begin
      if (complete) begin
        head_q <= head_q + 1'b1;
      end
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        if (insert_valid && (insert_epoch == EPOCH_W'(e))) begin
          valid_q[e] <= 1'b1;
        end else if (complete && (head_q == EPOCH_W'(e))) begin
          valid_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_EPOCHS; e++) begin
      if (insert_valid && (insert_epoch == EPOCH_W'(e))) begin
        entry_q[e] <= '{sync: insert_sync, tag: insert_tag, rd_slot: insert_rd_slot};
      end
    end
  end

  // stale marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        if (insert_valid && (insert_epoch == EPOCH_W'(e))) begin
          stale_q[e] <= insert_stale || !link_up;
        end else if (!link_up) begin
          stale_q[e] <= 1'b1;
        end
      end
    end
  end

  // sequence numbers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q <= '0;
      seq_done_q <= '0;
    end else begin
      if (insert_valid) begin
        seq_next_q <= seq_next_q + 1'b1;
      end
      if (complete) begin
        seq_done_q <= head_seq;
      end
    end
  end

  // apply a pending clear at its flush or once the ring is empty
  assign clear_apply       = clear_pending_q && ((complete && clear_at_head) || ring_empty);
  assign grp_err_applied   = clear_apply ? err_after_clear_q : grp_err_q;
  assign pending_applied   = clear_pending_q && !clear_apply;
  assign err_after_applied = err_after_clear_q && !clear_apply;

  // record a new clear, then let a set in the same cycle win
  always_comb begin
    grp_err_d         = grp_err_applied;
    clear_pending_d   = pending_applied;
    clear_seq_d       = clear_seq_q;
    clear_seq_en      = 1'b0;
    err_after_clear_d = err_after_applied;

    // a clear starts from the errors since its own w beat
    if (clear_valid) begin
      if (ring_empty) begin
        grp_err_d       = clear_err;
        clear_pending_d = 1'b0;
      end else if (!pending_applied) begin
        clear_pending_d   = 1'b1;
        clear_seq_d       = clear_seq_new;
        clear_seq_en      = 1'b1;
        err_after_clear_d = clear_err;
      end else if (clear_seq_q == clear_seq_new) begin
        err_after_clear_d = clear_err;
      end
    end

    if (grp_err_set) begin
      grp_err_d = 1'b1;
      if (clear_pending_d) begin
        err_after_clear_d = 1'b1;
      end
    end
  end

  // clear match for the next head, compared ahead of the late complete
  assign head_seq_after = seq_done_q + FLUSH_SEQ_W'(2);
  assign clear_seq_new  = seq_next_q + 1'b1;
  assign old_at_head    = (clear_seq_q == head_seq);
  assign old_after_head = (clear_seq_q == head_seq_after);
  assign new_at_head    = (clear_seq_new == head_seq);
  assign new_after_head = (clear_seq_new == head_seq_after);

  always_comb begin
    if (clear_seq_en) begin
      clear_at_head_d = clear_pending_d && (complete ? new_after_head : new_at_head);
    end else begin
      clear_at_head_d = clear_pending_d && (complete ? old_after_head : old_at_head);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_err_q         <= 1'b0;
      clear_pending_q   <= 1'b0;
      clear_seq_q       <= '0;
      err_after_clear_q <= 1'b0;
      clear_at_head_q   <= 1'b0;
    end else begin
      grp_err_q         <= grp_err_d;
      clear_pending_q   <= clear_pending_d;
      err_after_clear_q <= err_after_clear_d;
      clear_at_head_q   <= clear_at_head_d;
      if (clear_seq_en) begin
        clear_seq_q <= clear_seq_d;
      end
    end
  end

  assign grp_err  = grp_err_q;
  assign seq_next = seq_next_q;
  assign seq_done = seq_done_q;
  assign empty    = ring_empty;

endmodule
