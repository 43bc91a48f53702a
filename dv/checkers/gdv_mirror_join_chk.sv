module gdv_mirror_join_chk
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
#(
    localparam int unsigned IDS = MIRROR_IDS,
    localparam int unsigned ID_W = MIRROR_ID_W,
    localparam int unsigned ID_COUNT_W = MIRROR_ID_COUNT_W,
    localparam int unsigned TIME_W = MIRROR_TIMEOUT_W
) (
    input logic clk,
    input logic rst_n,

    input logic                               haz_issue_valid,
    input mirror_issue_t                      haz_issue,
    input logic                               join_haz_sync,
    input logic                               join_haz_broken,
    input logic          [    MIRROR_IDS-1:0] join_haz_ring_ready,
    input logic                               join_haz_free_valid,
    input logic          [MIRROR_ENTRY_W-1:0] join_haz_free_entry,

    input logic                  mem_bvalid,
    input logic                  mem_bready,
    input logic [  MEM_ID_W-1:0] mem_bid,
    input logic [AXI_RESP_W-1:0] mem_bresp,
    input logic                  link_bvalid,
    input logic                  link_bready,
    input logic [ LINK_ID_W-1:0] link_bid,
    input logic [AXI_RESP_W-1:0] link_bresp,
    input logic                  bmem_bvalid,
    input logic                  bmem_bready,
    input logic [  MEM_ID_W-1:0] bmem_bid,
    input logic [AXI_RESP_W-1:0] bmem_bresp,
    input logic                  mirror_link_up,

    input mirror_cmd_t                           regs_join_cmd,
    input logic           [MIRROR_TIMEOUT_W-1:0] regs_join_timeout,
    input mirror_status_t                        join_regs_status,
    input mirror_event_t                         join_regs_event,

    // inside the join
    input mirror_state_e                              state_q,
    input logic                                       break_now,
    input logic                                       link_valid_q,
    input logic          [  ID_W-1:0]                 link_id_q,
    input logic          [   IDS-1:0]                 ring_expire,
    input logic          [   IDS-1:0]                 head_done,
    input logic          [   IDS-1:0][ID_COUNT_W-1:0] owed,
    input logic          [   IDS-1:0][ID_COUNT_W-1:0] outstanding,
    input logic          [TIME_W-1:0]                 now_q,
    input logic          [TIME_W-1:0]                 due_q
);

  // A ring can be full with one more write of its id in the output register, so the followed state is deeper.
  localparam int unsigned SLOTS = 2 * MIRROR_RING_SLOTS;
  localparam int unsigned SLOT_W = MIRROR_SLOT_W + 1;
  localparam int unsigned ENTRY_W = MIRROR_ENTRY_W;
  localparam int unsigned COUNT_W = MIRROR_COUNT_W;
  localparam int unsigned SEQ_W = 32;

  // one write of the bridge, as the checker follows it
  typedef struct packed {
    mirror_kind_e          kind;
    logic                  persistent;
    logic [ENTRY_W-1:0]    entry;
    logic                  fabric_in;
    logic [AXI_RESP_W-1:0] fabric_resp;
    logic                  link_in;
    logic                  link_okay;
    logic                  failed;
    logic [SEQ_W-1:0]      link_seq;
  } write_t;

  // one link burst, by its place in the id's link order
  typedef struct packed {
    logic              live;
    logic              failed;
    logic [SLOT_W-1:0] index;
    logic [SEQ_W-1:0]  issued;
  } burst_t;

  // The first edge is skipped too, because a simulation can start in reset with the synchronized reset still at
  // its random start value.
  logic first_edge_done = 1'b0;

  always @(posedge clk) begin
    first_edge_done <= 1'b1;
  end

  logic                                       reset;
  logic          [     SEQ_W-1:0]             cycle_q;
  logic                                       link_up_q;
  mirror_state_e                              state_expected_q;

  // writes in issue order, and link bursts in link order, per id
  write_t        [       IDS-1:0][ SLOTS-1:0] write_q;
  logic          [       IDS-1:0][SLOT_W-1:0] write_wr_q;
  logic          [       IDS-1:0][SLOT_W-1:0] write_rd_q;
  logic          [       IDS-1:0][SLOT_W-1:0] write_fabric_q;
  logic          [       IDS-1:0][ SEQ_W-1:0] write_count_q;
  logic          [       IDS-1:0][ SEQ_W-1:0] fabric_open_q;
  burst_t        [       IDS-1:0][ SLOTS-1:0] burst_q;
  logic          [       IDS-1:0][ SEQ_W-1:0] burst_issued_q;
  logic          [       IDS-1:0][ SEQ_W-1:0] burst_accepted_q;
  logic          [       IDS-1:0][ SEQ_W-1:0] burst_matched_q;

  // fabric and link b as taken at the ports
  logic                                       fabric_q;
  logic          [      ID_W-1:0]             fabric_id_q;
  logic          [AXI_RESP_W-1:0]             fabric_resp_q;
  logic                                       link_q;
  logic          [      ID_W-1:0]             link_port_id_q;
  logic          [AXI_RESP_W-1:0]             link_resp_q;

  // this cycle, from the followed state
  logic          [      ID_W-1:0]             issue_id;
  logic          [      ID_W-1:0]             fabric_id;
  logic          [      ID_W-1:0]             link_id;
  logic          [      ID_W-1:0]             b_id;
  logic                                       b_take;
  logic          [       IDS-1:0]             match;
  logic          [       IDS-1:0]             dropped;
  logic          [       IDS-1:0]             oldest_waiting;
  logic          [       IDS-1:0]             expire_expected;
  logic          [       IDS-1:0]             overdue;
  logic          [       IDS-1:0][ SEQ_W-1:0] failed_in_flight;
  logic          [       IDS-1:0]             fail;
  logic          [       IDS-1:0]             ring_room;
  logic          [       IDS-1:0]             same_write_fill;
  logic                                       link_error;
  mirror_cause_t                              cause_expected;
  logic                                       break_expected;
  write_t                                     b_write;
  logic          [AXI_RESP_W-1:0]             b_resp_expected;
  logic                                       b_missed_expected;
  logic          [   COUNT_W-1:0]             outstanding_total;
  logic          [   COUNT_W-1:0]             owed_total;

  assign reset = !rst_n || !first_edge_done;
  assign issue_id = haz_issue.aw.id[ID_W-1:0];
  assign fabric_id = mem_bid[ID_W-1:0];
  assign link_id = link_bid[ID_W-1:0];
  assign b_id = bmem_bid[ID_W-1:0];
  assign b_take = bmem_bvalid && bmem_bready;
  assign b_write = write_q[b_id][write_rd_q[b_id]];

  function automatic logic [SLOT_W-1:0] place(input logic [SEQ_W-1:0] seq);
    return seq[SLOT_W-1:0];
  endfunction

  // expected matching, expiry and break of this cycle
  always_comb begin
    link_error = 1'b0;
    for (int unsigned k = 0; k < IDS; k++) begin
      burst_t oldest;
      oldest              = burst_q[k][place(burst_matched_q[k])];
      match[k]            = link_q && (link_port_id_q == ID_W'(k));
      dropped[k]          = match[k] && oldest.failed;
      oldest_waiting[k]   = (burst_matched_q[k] != burst_issued_q[k]) && !oldest.failed;
      expire_expected[k]  = oldest_waiting[k] && (oldest.issued + SEQ_W'(regs_join_timeout) + 1 == cycle_q);
      overdue[k]          = oldest_waiting[k] && (oldest.issued + SEQ_W'(regs_join_timeout) + 1 < cycle_q);
      link_error          = link_error || (match[k] && !dropped[k] && (link_resp_q != RESP_OKAY));
      failed_in_flight[k] = '0;
      for (int unsigned n = 0; n < SLOTS; n++) begin
        logic [SEQ_W-1:0] seq;
        seq = burst_matched_q[k] + SEQ_W'(n);
        if ((seq < burst_issued_q[k]) && burst_q[k][place(seq)].failed) begin
          failed_in_flight[k] = failed_in_flight[k] + 1'b1;
        end
      end
      // a write that has left the ring for the output register no longer holds a slot
      ring_room[k] = (write_count_q[k] - SEQ_W'(bmem_bvalid && (b_id == ID_W'(k)))) < SEQ_W'(MIRROR_RING_SLOTS);
      same_write_fill[k] = fabric_q && (fabric_id_q == ID_W'(k)) && match[k] && !dropped[k] && oldest.live
                           && (oldest.index == write_fabric_q[k]);
    end
    cause_expected = '{
        link_err: (state_expected_q == MIRROR_SYNC) && link_error,
        timeout: (state_expected_q == MIRROR_SYNC) && (expire_expected != '0),
        link_down: (state_expected_q == MIRROR_SYNC) && !link_up_q
    };
    break_expected = cause_expected.link_err || cause_expected.timeout || cause_expected.link_down;
    for (int unsigned k = 0; k < IDS; k++) begin
      fail[k] = break_expected || expire_expected[k];
    end
  end

  // response owed to the bridge for the oldest write of the b's id
  always_comb begin
    b_missed_expected = (b_write.kind == KIND_BROKEN) || ((b_write.kind == KIND_MIRRORED)
        && (!b_write.link_in || b_write.failed || !b_write.link_okay || (b_write.fabric_resp != RESP_OKAY)));
    if (b_write.fabric_resp[1]) begin
      b_resp_expected = b_write.fabric_resp;
    end else if ((b_write.fabric_resp == RESP_OKAY) && ((b_write.kind == KIND_PLAIN)
                 || ((b_write.kind == KIND_MIRRORED) && b_write.link_in && !b_write.failed && b_write.link_okay))) begin
      b_resp_expected = RESP_OKAY;
    end else begin
      b_resp_expected = RESP_SLVERR;
    end
  end

  always_comb begin
    outstanding_total = '0;
    owed_total        = '0;
    for (int unsigned k = 0; k < IDS; k++) begin
      outstanding_total = outstanding_total + COUNT_W'(burst_issued_q[k] - burst_accepted_q[k]);
      owed_total        = owed_total + COUNT_W'(owed[k]);
    end
  end

  // follow every write and burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q          <= '0;
      link_up_q        <= 1'b0;
      state_expected_q <= MIRROR_OFF;
      fabric_q         <= 1'b0;
      link_q           <= 1'b0;
      write_wr_q       <= '0;
      write_rd_q       <= '0;
      write_fabric_q   <= '0;
      write_count_q    <= '0;
      fabric_open_q    <= '0;
      burst_issued_q   <= '0;
      burst_accepted_q <= '0;
      burst_matched_q  <= '0;
    end else begin
      cycle_q   <= cycle_q + 1'b1;
      link_up_q <= mirror_link_up;
      if (regs_join_cmd.enter_off) begin
        state_expected_q <= MIRROR_OFF;
      end else if (regs_join_cmd.enter_sync) begin
        state_expected_q <= MIRROR_SYNC;
      end else if (break_expected) begin
        state_expected_q <= MIRROR_BROKEN;
      end

      fabric_q <= mem_bvalid && mem_bready;
      link_q   <= link_bvalid && link_bready;
      if (mem_bvalid && mem_bready) begin
        fabric_id_q   <= fabric_id;
        fabric_resp_q <= mem_bresp;
      end
      if (link_bvalid && link_bready) begin
        link_port_id_q <= link_id;
        link_resp_q    <= link_bresp;
      end

      for (int unsigned k = 0; k < IDS; k++) begin
        logic   [SEQ_W-1:0] matched;
        burst_t             oldest;
        oldest  = burst_q[k][place(burst_matched_q[k])];
        matched = burst_matched_q[k] + SEQ_W'(match[k]);

        // a matched link b fills its write unless that one failed earlier
        if (match[k] && !dropped[k] && oldest.live) begin
          write_q[k][oldest.index].link_in   <= 1'b1;
          write_q[k][oldest.index].link_okay <= (link_resp_q == RESP_OKAY);
        end
        burst_matched_q[k] <= matched;

        // a break or an expiry fails every burst still waiting after the match
        if (fail[k]) begin
          for (int unsigned n = 0; n < SLOTS; n++) begin
            logic   [SEQ_W-1:0] seq;
            burst_t             burst;
            seq   = matched + SEQ_W'(n);
            burst = burst_q[k][place(seq)];
            if ((seq < burst_issued_q[k]) && !burst.failed) begin
              burst_q[k][place(seq)].failed <= 1'b1;
              if (burst.live) begin
                write_q[k][burst.index].failed <= 1'b1;
              end
            end
          end
        end

        if (link_bvalid && link_bready && (link_id == ID_W'(k))) begin
          burst_accepted_q[k] <= burst_accepted_q[k] + 1'b1;
        end

        // issue
        if (haz_issue_valid && (issue_id == ID_W'(k))) begin
          write_q[k][write_wr_q[k]] <= '{
              kind: haz_issue.kind,
              persistent: haz_issue.aw.persistent,
              entry: haz_issue.entry,
              fabric_in: 1'b0,
              fabric_resp: RESP_OKAY,
              link_in: 1'b0,
              link_okay: 1'b0,
              failed: 1'b0,
              link_seq: burst_issued_q[k]
          };
          write_wr_q[k] <= write_wr_q[k] + 1'b1;
          if (haz_issue.kind == KIND_MIRRORED) begin
            burst_q[k][place(
                burst_issued_q[k]
            )] <=
            '{live: 1'b1, failed: 1'b0, index: write_wr_q[k], issued: cycle_q};
            burst_issued_q[k] <= burst_issued_q[k] + 1'b1;
          end
        end

        // fabric b in order
        if (fabric_q && (fabric_id_q == ID_W'(k))) begin
          write_q[k][write_fabric_q[k]].fabric_in   <= 1'b1;
          write_q[k][write_fabric_q[k]].fabric_resp <= fabric_resp_q;
          write_fabric_q[k]                         <= write_fabric_q[k] + 1'b1;
        end
        fabric_open_q[k] <= fabric_open_q[k] + SEQ_W'(haz_issue_valid && (issue_id == ID_W'(k)))
                            - SEQ_W'(mem_bvalid && mem_bready && (fabric_id == ID_W'(k)));

        // b to the bridge; a burst still in flight forgets its write
        if (b_take && (b_id == ID_W'(k))) begin
          write_rd_q[k] <= write_rd_q[k] + 1'b1;
          if ((b_write.kind == KIND_MIRRORED) && (b_write.link_seq >= matched)) begin
            burst_q[k][place(b_write.link_seq)].live <= 1'b0;
          end
        end
        write_count_q[k] <= write_count_q[k] + SEQ_W'(haz_issue_valid && (issue_id == ID_W'(k)))
                            - SEQ_W'(b_take && (b_id == ID_W'(k)));
      end
    end
  end

  // outputs in reset, from its second cycle because a simulation can start in reset without an edge on it
  assert property (@(posedge clk) !rst_n [* 2] |-> !mem_bready && !link_bready && !bmem_bvalid);
  assert property (@(posedge clk) !rst_n [* 2] |-> !join_haz_free_valid);

  // readies from flops, high out of reset
  assert property (@(posedge clk) disable iff (reset) $rose(rst_n) |-> !mem_bready && !link_bready);
  assert property (@(posedge clk) disable iff (reset) mem_bready |=> mem_bready && link_bready);

  // b to the bridge holds until taken
  assert property (@(posedge clk) disable iff (reset) bmem_bvalid && !bmem_bready |=> bmem_bvalid && $stable(
      {bmem_bid, bmem_bresp}
  ));

  // ids are the host number; a b only for a burst in flight
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |-> haz_issue.aw.id < MEM_ID_W'(IDS));
  assert property (@(posedge clk) disable iff (reset) mem_bvalid |-> mem_bid < MEM_ID_W'(IDS));
  assert property (@(posedge clk) disable iff (reset) link_bvalid |-> link_bid < LINK_ID_W'(IDS));
  assert property (@(posedge clk) disable iff (reset) mem_bvalid && mem_bready |-> fabric_open_q[fabric_id] != '0);
  assert property (@(posedge clk) disable iff (reset)
      link_bvalid && link_bready |-> burst_accepted_q[link_id] != burst_issued_q[link_id]);

  // rings: an issue only into a free slot, and the ready says exactly that
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |-> ring_room[issue_id]);
  assert property (@(posedge clk) disable iff (reset) join_haz_ring_ready == ring_room);
  assert property (@(posedge clk) disable iff (reset)
      haz_issue_valid && (haz_issue.kind == KIND_MIRRORED) |-> (ring_expire == '0) && !break_now);
  assert property (@(posedge clk) disable iff (reset)
      haz_issue_valid && (haz_issue.kind == KIND_MIRRORED) |-> due_q == now_q + regs_join_timeout);

  // state, break and events
  assert property (@(posedge clk) disable iff (reset) state_q == state_expected_q);
  assert property (@(posedge clk) disable iff (reset) ring_expire == expire_expected);
  assert property (@(posedge clk) disable iff (reset) break_now == break_expected);
  assert property (@(posedge clk) disable iff (reset) join_regs_event.cause == cause_expected);
  assert property (@(posedge clk) disable iff (reset)
      join_regs_event.stale_timeout == ((state_q != MIRROR_SYNC) && (expire_expected != '0)));
  assert property (@(posedge clk) disable iff (reset) join_haz_sync == ((state_q == MIRROR_SYNC) && !break_expected));
  assert property (@(posedge clk) disable iff (reset)
      join_haz_broken == ((state_q == MIRROR_BROKEN) || break_expected));

  // owed link b: the failed bursts still in flight, never more than the bursts outstanding, none in SYNC
  for (genvar k = 0; k < IDS; k++) begin : g_id
    assert property (@(posedge clk) disable iff (reset) SEQ_W'(owed[k]) == failed_in_flight[k]);
    assert property (@(posedge clk) disable iff (reset)
        owed[k] <= outstanding[k] + ID_COUNT_W'(link_valid_q && (link_id_q == ID_W'(k))));
    assert property (@(posedge clk) disable iff (reset) state_q == MIRROR_SYNC |-> owed[k] == '0);
    assert property (@(posedge clk) disable iff (reset)
        SEQ_W'(outstanding[k]) == burst_issued_q[k] - burst_accepted_q[k]);

    // no mirrored write waits for its link outcome past its timeout
    assert property (@(posedge clk) disable iff (reset) !overdue[k]);
  end

  // b to the bridge: one per write, in issue order, with the response of the rules
  assert property (@(posedge clk) disable iff (reset) b_take |-> write_count_q[b_id] != '0);
  assert property (@(posedge clk) disable iff (reset)
      b_take |-> b_write.fabric_in && ((b_write.kind != KIND_MIRRORED) || b_write.link_in || b_write.failed));
  assert property (@(posedge clk) disable iff (reset) b_take |-> bmem_bresp == b_resp_expected);
  assert property (@(posedge clk) disable iff (reset)
      b_take && (bmem_bresp == RESP_OKAY) && (b_write.kind == KIND_MIRRORED)
      |-> (b_write.fabric_resp == RESP_OKAY) && b_write.link_in && b_write.link_okay);
  assert property (@(posedge clk) disable iff (reset)
      b_take && (bmem_bresp == RESP_OKAY) |-> b_write.kind != KIND_BROKEN);
  assert property (@(posedge clk) disable iff (reset) join_regs_event.missed == (b_take && b_missed_expected));
  assert property (@(posedge clk) disable iff (reset) join_haz_free_valid == (b_take && b_write.persistent));
  assert property (@(posedge clk) disable iff (reset) join_haz_free_valid |-> join_haz_free_entry == b_write.entry);

  // status, as at the end of the previous cycle
  assert property (@(posedge clk) disable iff (reset) join_regs_status.state == state_q);
  assert property (@(posedge clk) disable iff (reset) join_regs_status.link_up == link_up_q);
  assert property (@(posedge clk) disable iff (reset) join_regs_status.outstanding == outstanding_total);
  assert property (@(posedge clk) disable iff (reset) join_regs_status.owed == owed_total);
  assert property (@(posedge clk) disable iff (reset) join_regs_status.idle == (outstanding_total == '0));

  // where requests meet
  link_b_in_link_down_break :
  cover property (@(posedge clk) disable iff (reset) (match & ~dropped) != '0 && cause_expected.link_down);
  link_b_in_timeout_break :
  cover property (@(posedge clk) disable iff (reset) (match & ~dropped) != '0 && cause_expected.timeout);
  link_b_in_own_expiry :
  cover property (@(posedge clk) disable iff (reset) (match & ~dropped & expire_expected) != '0);
  link_b_in_own_stale_expiry :
  cover property (@(posedge clk) disable iff (reset)
      (match & ~dropped & expire_expected) != '0 && (state_q != MIRROR_SYNC));
  enter_off_in_break :
  cover property (@(posedge clk) disable iff (reset) regs_join_cmd.enter_off && break_now);
  issue_in_break :
  cover property (@(posedge clk) disable iff (reset) haz_issue_valid && haz_issue.aw.persistent && break_now);
  fabric_and_link_b_of_one_write :
  cover property (@(posedge clk) disable iff (reset) same_write_fill != '0);
  link_b_dropped_as_owed :
  cover property (@(posedge clk) disable iff (reset) dropped != '0);
  two_heads_complete :
  cover property (@(posedge clk) disable iff (reset) $countones(head_done) >= 2);
  expiry_at_timeout_zero :
  cover property (@(posedge clk) disable iff (reset) (ring_expire != '0) && (regs_join_timeout == '0));
  ring_full :
  cover property (@(posedge clk) disable iff (reset) join_haz_ring_ready != '1);

  // causes and events
  break_link_err :
  cover property (@(posedge clk) disable iff (reset) join_regs_event.cause.link_err);
  break_timeout :
  cover property (@(posedge clk) disable iff (reset) join_regs_event.cause.timeout);
  break_link_down :
  cover property (@(posedge clk) disable iff (reset) join_regs_event.cause.link_down);
  break_two_causes :
  cover property (@(posedge clk) disable iff (reset) $countones(join_regs_event.cause) >= 2);
  stale_timeout :
  cover property (@(posedge clk) disable iff (reset) join_regs_event.stale_timeout);

  // responses to the bridge
  okay_mirrored :
  cover property (@(posedge clk) disable iff (reset)
      b_take && (b_write.kind == KIND_MIRRORED) && (bmem_bresp == RESP_OKAY));
  okay_plain :
  cover property (@(posedge clk) disable iff (reset) b_take && (b_write.kind == KIND_PLAIN) && (bmem_bresp == RESP_OKAY));
  slverr_broken :
  cover property (@(posedge clk) disable iff (reset) b_take && (b_write.kind == KIND_BROKEN));
  slverr_link_error :
  cover property (@(posedge clk) disable iff (reset)
      b_take && (b_write.kind == KIND_MIRRORED) && b_write.link_in && !b_write.link_okay && !b_write.failed);
  slverr_link_failed :
  cover property (@(posedge clk) disable iff (reset) b_take && (b_write.kind == KIND_MIRRORED) && b_write.failed);
  fabric_error_mirrored :
  cover property (@(posedge clk) disable iff (reset)
      b_take && (b_write.kind == KIND_MIRRORED) && b_write.fabric_resp[1] && b_write.link_okay);
  fabric_decerr :
  cover property (@(posedge clk) disable iff (reset) b_take && (bmem_bresp == RESP_DECERR));
  b_backpressure :
  cover property (@(posedge clk) disable iff (reset) bmem_bvalid && !bmem_bready);

endmodule

bind gdv_mirror_join gdv_mirror_join_chk u_chk (.*);
