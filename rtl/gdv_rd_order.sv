module gdv_rd_order
  import gdv_pkg::*;
  import gdv_route_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          host_link_up,
    input  logic                          ingress_order_alloc_valid,
    input  rd_alloc_t                     ingress_order_alloc,
    output logic                          order_ingress_credit,
    output logic          [RD_SLOT_W-1:0] order_ingress_credit_slot,
    input  logic                          tracker_order_alloc_valid,
    // host is decoded by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_trk_alloc_t                 tracker_order_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          order_table_alloc_discard,
    output logic                          order_table_alloc_seg,
    input  logic                          regs_order_rsp_valid,
    input  reg_rsp_t                      regs_order_rsp,
    input  logic                          flush_order_rsp_valid,
    input  reg_rsp_t                      flush_order_rsp,
    input  logic                          arrive_order_valid_a2,
    input  logic          [RD_SLOT_W-1:0] arrive_order_slot_a2,
    input  logic                          arrive_order_seg_a2,
    output logic                          order_return_pick_valid,
    output rd_pick_t                      order_return_pick,
    input  logic                          return_order_pick_ready,
    input  logic                          return_order_done_valid,
    input  logic          [RD_SLOT_W-1:0] return_order_done_slot,
    output logic          [ RD_SLOTS-1:0] order_return_stale
);

  localparam int unsigned PICK_W = $bits(rd_pick_t);

  // slot state
  logic      [ RD_SLOTS-1:0]                    allocated_q;
  logic      [ RD_SLOTS-1:0]                    picked_q;
  logic      [ RD_SLOTS-1:0]                    done_q;
  logic      [ RD_SLOTS-1:0]                    stale_q;
  logic      [ RD_SLOTS-1:0]                    fault_q;
  logic      [ RD_SLOTS-1:0]                    rsp_valid_q;
  logic      [ RD_SLOTS-1:0]                    seg_last_q;
  logic      [ RD_SLOTS-1:0]                    blocked_q;
  logic      [ RD_SLOTS-1:0]                    tail_q;
  logic      [ RD_SLOTS-1:0][SEGS_PER_SLOT-1:0] seg_valid_q;
  logic      [ RD_SLOTS-1:0][SEGS_PER_SLOT-1:0] seg_arrived_q;
  logic      [ RD_SLOTS-1:0][    RD_SLOT_W-1:0] wait_on_q;

  // slot contents
  logic      [ RD_SLOTS-1:0][    HOST_ID_W-1:0] id_q;
  logic      [ RD_SLOTS-1:0][    AXI_LEN_W-1:0] len_q;
  rd_seg_t   [ RD_SLOTS-1:0][SEGS_PER_SLOT-1:0] seg_q;
  logic      [ RD_SLOTS-1:0][   REG_DATA_W-1:0] rsp_data_q;
  logic      [ RD_SLOTS-1:0][       LANE_W-1:0] rsp_lane_q;
  axi_resp_e [ RD_SLOTS-1:0]                    rsp_resp_q;

  logic                                         release_valid_q;
  logic      [RD_SLOT_W-1:0]                    release_slot_q;

  logic      [ RD_SLOTS-1:0]                    id_match;
  logic                                         alloc_blocked;
  logic      [RD_SLOT_W-1:0]                    alloc_wait_on;
  logic                                         trk_record;
  logic                                         regs_record;
  logic                                         flush_record;
  logic      [ RD_SLOTS-1:0]                    ready;
  logic      [ RD_SLOTS-1:0]                    eligible;
  logic      [ RD_SLOTS-1:0]                    rsp_arrive;
  logic      [ RD_SLOTS-1:0]                    eligible_q;
  logic      [ RD_SLOTS-1:0]                    candidate;
  logic      [ RD_SLOTS-1:0]                    eligible_upper;
  logic      [ RD_SLOTS-1:0]                    candidate_next;
  logic      [ RD_SLOTS-1:0]                    eligible_upper_next;
  logic                                         choice_valid;
  logic      [ RD_SLOTS-1:0]                    upper_q;
  logic      [RD_SLOT_W-1:0]                    oldest_ptr_q;
  logic                                         oldest_advance;
  logic      [ RD_SLOTS-1:0]                    choice;
  logic      [RD_SLOT_W-1:0]                    choice_slot;
  logic                                         pick_valid_q;
  logic      [ RD_SLOTS-1:0]                    pick_onehot_q;
  logic      [RD_SLOT_W-1:0]                    pick_slot_q;
  logic                                         pick_fire;
  rd_pick_t  [ RD_SLOTS-1:0]                    slot_view;
  logic      [   PICK_W-1:0]                    pick_bits;

  function automatic logic [RD_SLOT_W-1:0] onehot_index(input logic [RD_SLOTS-1:0] onehot);
    logic [RD_SLOT_W-1:0] index;
    index = '0;
    for (int s = 0; s < RD_SLOTS; s++) begin
      index |= {RD_SLOT_W{onehot[s]}} & RD_SLOT_W'(s);
    end
    return index;
  endfunction

  // log-depth prefix rather than an increment, to keep the 64-wide pick short
  function automatic logic [RD_SLOTS-1:0] lowest_set(input logic [RD_SLOTS-1:0] vector);
    logic [RD_SLOTS-1:0] below;
    below = vector << 1;
    for (int step = 1; step < RD_SLOTS; step *= 2) begin
      below |= below << step;
    end
    return vector & ~below;
  endfunction

  // predecessor of a new slot with the same id
  always_comb begin
    for (int s = 0; s < RD_SLOTS; s++) begin
      id_match[s] = tail_q[s] && (id_q[s] == ingress_order_alloc.id);
    end
  end

  assign alloc_blocked = (id_match & ~(pick_onehot_q &{RD_SLOTS{pick_fire}})) != '0;
  assign alloc_wait_on = onehot_index(id_match);

  // responses for stale or answered slots are dropped
  assign order_table_alloc_discard = tracker_order_alloc.stale || !host_link_up || stale_q[tracker_order_alloc.slot];
  assign order_table_alloc_seg = seg_valid_q[tracker_order_alloc.slot][0];
  assign trk_record = tracker_order_alloc_valid && !order_table_alloc_discard;
  assign regs_record = regs_order_rsp_valid && !regs_order_rsp.stale && host_link_up && !stale_q[regs_order_rsp.slot];
  assign flush_record = flush_order_rsp_valid && !flush_order_rsp.stale && host_link_up &&
                        !stale_q[flush_order_rsp.slot];

  // slots whose id has nothing older pending
  always_comb begin
    for (int s = 0; s < RD_SLOTS; s++) begin
      ready[s] = stale_q[s] || fault_q[s] || rsp_valid_q[s] ||
                 (seg_last_q[s] && seg_arrived_q[s][0] &&
                  (!seg_valid_q[s][1] || seg_arrived_q[s][1]));
      eligible[s] = allocated_q[s] && !picked_q[s] && !blocked_q[s] && ready[s];
    end
  end

  // a slot becomes eligible one cycle late to keep the pick off the readiness logic. the only
  // way out of eligible is a pick, and picked_q masks it from the next cycle on. a register or
  // flush response is taken in at once, which saves that cycle on the flush latency.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible | (rsp_arrive & allocated_q & ~picked_q & ~blocked_q);
    end
  end

  // age pointer, a slot a cycle past picked slots. it skips a free slot only while some slot
  // waits for its pick, so that it rests where the next read is most likely placed.
  assign oldest_advance = allocated_q[oldest_ptr_q] ? picked_q[oldest_ptr_q] : ((allocated_q & ~picked_q) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_ptr_q <= '0;
    end else if (oldest_advance) begin
      oldest_ptr_q <= oldest_ptr_q + 1'b1;
    end
  end

  // slots at or above the age pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q <= '1;
    end else if (oldest_advance) begin
      if (oldest_ptr_q == RD_SLOT_W'(RD_SLOTS - 1)) begin
        upper_q <= '1;
      end else begin
        upper_q[oldest_ptr_q] <= 1'b0;
      end
    end
  end

  // oldest first from the age pointer, chosen again every cycle. a pick that fires must be left
  // out, because its picked_q bit is set only in the next cycle. both choices are made and the
  // handshake selects one at the end, to keep it off the search.
  assign candidate = eligible_q & ~picked_q;
  assign candidate_next = candidate & ~pick_onehot_q;
  assign eligible_upper = candidate & upper_q;
  assign eligible_upper_next = candidate_next & upper_q;

  always_comb begin
    if (pick_fire) begin
      choice_valid = candidate_next != '0;
      if (eligible_upper_next != '0) begin
        choice = lowest_set(eligible_upper_next);
        choice_slot = lowest_index(eligible_upper_next);
      end else begin
        choice = lowest_set(candidate_next);
        choice_slot = lowest_index(candidate_next);
      end
    end else begin
      choice_valid = candidate != '0;
      if (eligible_upper != '0) begin
        choice = lowest_set(eligible_upper);
        choice_slot = lowest_index(eligible_upper);
      end else begin
        choice = lowest_set(candidate);
        choice_slot = lowest_index(candidate);
      end
    end
  end

  // the pick is registered and its fields are selected from the one-hot in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_onehot_q <= '0;
      pick_slot_q   <= '0;
    end else begin
      pick_valid_q  <= choice_valid;
      pick_onehot_q <= choice;
      pick_slot_q   <= choice_slot;
    end
  end

  assign order_return_pick_valid = pick_valid_q;
  assign pick_fire = pick_valid_q && return_order_pick_ready;

  always_comb begin
    for (int s = 0; s < RD_SLOTS; s++) begin
      slot_view[s].slot = RD_SLOT_W'(s);
      slot_view[s].id   = id_q[s];
      slot_view[s].len  = len_q[s];
      if (stale_q[s] || fault_q[s]) begin
        slot_view[s].mode = PICK_ZERO;
      end else if (rsp_valid_q[s]) begin
        slot_view[s].mode = PICK_REG;
      end else begin
        slot_view[s].mode = PICK_MEM;
      end
      slot_view[s].seg_valid = seg_valid_q[s];
      slot_view[s].seg_arrived = seg_arrived_q[s];
      slot_view[s].seg = seg_q[s];
      slot_view[s].data = rsp_data_q[s];
      slot_view[s].lane = rsp_lane_q[s];
      slot_view[s].resp = rsp_resp_q[s];
    end
  end

  // and-or select on the registered one-hot
  always_comb begin
    pick_bits = '0;
    for (int s = 0; s < RD_SLOTS; s++) begin
      pick_bits |= {PICK_W{pick_onehot_q[s]}} & slot_view[s];
    end
    order_return_pick = pick_bits;
    order_return_pick.slot = pick_slot_q;
    if (arrive_order_valid_a2 && (arrive_order_slot_a2 == pick_slot_q)) begin
      order_return_pick.seg_arrived[arrive_order_seg_a2] = 1'b1;
    end
  end

  // a slot leaves the cycle after its last beat, in any order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= return_order_done_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_slot_q <= '0;
    end else if (return_order_done_valid) begin
      release_slot_q <= return_order_done_slot;
    end
  end

  assign order_ingress_credit      = release_valid_q;
  assign order_ingress_credit_slot = release_slot_q;
  assign order_return_stale        = stale_q;

  // per-slot control
  for (genvar s = 0; s < RD_SLOTS; s++) begin : g_slot
    logic alloc_hit;
    logic release_hit;
    logic pick_hit;
    logic trk_hit;
    logic regs_hit;
    logic flush_hit;

    assign alloc_hit = ingress_order_alloc_valid && (ingress_order_alloc.slot == RD_SLOT_W'(s));
    assign release_hit = done_q[s];
    assign pick_hit = pick_fire && pick_onehot_q[s];
    assign trk_hit = trk_record && (tracker_order_alloc.slot == RD_SLOT_W'(s));
    assign regs_hit = regs_record && (regs_order_rsp.slot == RD_SLOT_W'(s));
    assign flush_hit = flush_record && (flush_order_rsp.slot == RD_SLOT_W'(s));
    assign rsp_arrive[s] = regs_hit || flush_hit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        allocated_q[s]   <= 1'b0;
        picked_q[s]      <= 1'b0;
        done_q[s]        <= 1'b0;
        stale_q[s]       <= 1'b0;
        fault_q[s]       <= 1'b0;
        rsp_valid_q[s]   <= 1'b0;
        seg_last_q[s]    <= 1'b0;
        blocked_q[s]     <= 1'b0;
        tail_q[s]        <= 1'b0;
        seg_valid_q[s]   <= '0;
        seg_arrived_q[s] <= '0;
        wait_on_q[s]     <= '0;
      end else if (alloc_hit) begin
        allocated_q[s]   <= 1'b1;
        picked_q[s]      <= 1'b0;
        done_q[s]        <= 1'b0;
        stale_q[s]       <= !host_link_up;
        fault_q[s]       <= ingress_order_alloc.fault;
        rsp_valid_q[s]   <= 1'b0;
        seg_last_q[s]    <= 1'b0;
        blocked_q[s]     <= alloc_blocked;
        tail_q[s]        <= 1'b1;
        seg_valid_q[s]   <= '0;
        seg_arrived_q[s] <= '0;
        wait_on_q[s]     <= alloc_wait_on;
      end else begin
        if (release_hit) begin
          allocated_q[s] <= 1'b0;
          picked_q[s]    <= 1'b0;
          done_q[s]      <= 1'b0;
        end else begin
          if (pick_hit) begin
            picked_q[s] <= 1'b1;
          end
          if (return_order_done_valid && (return_order_done_slot == RD_SLOT_W'(s))) begin
            done_q[s] <= 1'b1;
          end
        end
        if (!host_link_up && allocated_q[s]) begin
          stale_q[s] <= 1'b1;
        end
        if (regs_hit || flush_hit) begin
          rsp_valid_q[s] <= 1'b1;
        end
        if (trk_hit) begin
          seg_valid_q[s][order_table_alloc_seg] <= 1'b1;
          seg_last_q[s] <= tracker_order_alloc.seg_last;
        end
        if (arrive_order_valid_a2 && (arrive_order_slot_a2 == RD_SLOT_W'(s))) begin
          seg_arrived_q[s][arrive_order_seg_a2] <= 1'b1;
        end
        if (pick_hit || (ingress_order_alloc_valid && id_match[s])) begin
          tail_q[s] <= 1'b0;
        end
        if (pick_fire && (wait_on_q[s] == pick_slot_q)) begin
          blocked_q[s] <= 1'b0;
        end
      end
    end

    // contents
    always_ff @(posedge clk) begin
      if (alloc_hit) begin
        id_q[s]  <= ingress_order_alloc.id;
        len_q[s] <= ingress_order_alloc.len;
      end
      if (trk_hit) begin
        seg_q[s][order_table_alloc_seg] <= '{
            tracker: tracker_order_alloc.tracker,
            first_beat: tracker_order_alloc.first_beat,
            beats: tracker_order_alloc.beats,
            window: tracker_order_alloc.window
        };
      end
      if (regs_hit) begin
        rsp_data_q[s] <= regs_order_rsp.data;
        rsp_lane_q[s] <= regs_order_rsp.lane;
        rsp_resp_q[s] <= regs_order_rsp.resp;
      end else if (flush_hit) begin
        rsp_data_q[s] <= flush_order_rsp.data;
        rsp_lane_q[s] <= flush_order_rsp.lane;
        rsp_resp_q[s] <= flush_order_rsp.resp;
      end
    end
  end

endmodule
