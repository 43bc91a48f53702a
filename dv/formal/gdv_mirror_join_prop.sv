`include "gdv_prop_defs.svh"

module gdv_mirror_join_prop
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
#(
    // cycles from the later of a write's fabric B and its timeout to its B at a bridge that is always ready
    parameter int unsigned ANSWER_BOUND = MIRROR_IDS * MIRROR_RING_SLOTS + 2,
    localparam int unsigned IDS = MIRROR_IDS,
    localparam int unsigned ID_W = MIRROR_ID_W,
    localparam int unsigned ENTRY_W = MIRROR_ENTRY_W,
    localparam int unsigned TIME_W = MIRROR_TIMEOUT_W,
    // id, response, missed, persistent and entry of the B in the output register
    localparam int unsigned OUT_W = ID_W + AXI_RESP_W + 2 + ENTRY_W
) (
    input logic clk,
    input logic rst_n,

    input logic                            haz_issue_valid,
    input mirror_issue_t                   haz_issue,
    input logic                            join_haz_sync,
    input logic                            join_haz_broken,
    input logic           [       IDS-1:0] join_haz_ring_ready,
    input logic                            join_haz_free_valid,
    input logic           [   ENTRY_W-1:0] join_haz_free_entry,
    input logic                            mem_bvalid,
    input logic                            mem_bready,
    input logic           [  MEM_ID_W-1:0] mem_bid,
    input logic           [AXI_RESP_W-1:0] mem_bresp,
    input logic                            link_bvalid,
    input logic                            link_bready,
    input logic           [ LINK_ID_W-1:0] link_bid,
    input logic           [AXI_RESP_W-1:0] link_bresp,
    input logic                            bmem_bvalid,
    input logic                            bmem_bready,
    input logic           [  MEM_ID_W-1:0] bmem_bid,
    input logic           [AXI_RESP_W-1:0] bmem_bresp,
    input mirror_cmd_t                     regs_join_cmd,
    input logic           [    TIME_W-1:0] regs_join_timeout,
    input mirror_status_t                  join_regs_status,

    // inside the join
    input logic          [           IDS-1:0][MIRROR_ID_COUNT_W-1:0] owed,
    input logic          [           IDS-1:0][MIRROR_ID_COUNT_W-1:0] outstanding,
    input mirror_state_e                                             state_q,
    input logic          [        TIME_W-1:0]                        now_q,
    input logic          [        TIME_W-1:0]                        due_q,
    input logic                                                      fabric_valid_q,
    input logic          [          ID_W-1:0]                        fabric_id_q,
    input logic          [    AXI_RESP_W-1:0]                        fabric_resp_q,
    input logic                                                      link_valid_q,
    input logic          [          ID_W-1:0]                        link_id_q,
    input logic          [    AXI_RESP_W-1:0]                        link_resp_q,
    input logic                                                      out_valid_q,
    input logic          [         OUT_W-1:0]                        out_q,
    input logic          [MIRROR_COUNT_W-1:0]                        outstanding_q,
    input logic          [MIRROR_COUNT_W-1:0]                        owed_q,
    input logic                                                      idle_q
);

  localparam int unsigned SLOTS = MIRROR_RING_SLOTS;
  localparam int unsigned SLOT_W = MIRROR_SLOT_W;
  localparam int unsigned COUNT_W = MIRROR_ID_COUNT_W;
  localparam int unsigned OPEN_W = $clog2(SLOTS + 2) + 1;
  // The ages stop at 31 in the proofs, above every bound at MIRROR_TIMEOUT 3 or less.
`ifdef FORMAL
  localparam int unsigned AGE_W = 5;
`else
  localparam int unsigned AGE_W = TIME_W + 2;
`endif
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  function automatic logic [AGE_W-1:0] age_next(input logic [AGE_W-1:0] age);
    return (age == AGE_MAX) ? age : age + 1'b1;
  endfunction

  // handshakes of this cycle
  logic         [ID_W-1:0] issue_id;
  logic         [ID_W-1:0] fabric_id;
  logic         [ID_W-1:0] link_id;
  logic         [ID_W-1:0] b_id;
  logic                    issue_mirrored;
  logic                    fabric_take;
  logic                    link_take;
  logic                    b_take;
  mirror_kind_e            kind_expected;

  assign issue_id       = haz_issue.aw.id[ID_W-1:0];
  assign fabric_id      = mem_bid[ID_W-1:0];
  assign link_id        = link_bid[ID_W-1:0];
  assign b_id           = bmem_bid[ID_W-1:0];
  assign issue_mirrored = haz_issue_valid && (haz_issue.kind == KIND_MIRRORED);
  assign fabric_take    = mem_bvalid && mem_bready;
  assign link_take      = link_bvalid && link_bready;
  assign b_take         = bmem_bvalid && bmem_bready;

  always_comb begin
    kind_expected = KIND_PLAIN;
    if (haz_issue.aw.persistent && join_haz_sync) begin
      kind_expected = KIND_MIRRORED;
    end else if (haz_issue.aw.persistent && join_haz_broken) begin
      kind_expected = KIND_BROKEN;
    end
  end

  // writes without B to the bridge, writes without fabric B and link bursts without link B, per id
  logic [IDS-1:0][OPEN_W-1:0] writes_open_q;
  logic [IDS-1:0][OPEN_W-1:0] fabric_wait_q;
  logic [IDS-1:0][OPEN_W-1:0] link_wait_q;
  logic [IDS-1:0]             link_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open_q <= '0;
      fabric_wait_q <= '0;
      link_wait_q   <= '0;
      link_b_q      <= '0;
    end else begin
      for (int unsigned k = 0; k < IDS; k++) begin
        writes_open_q[k] <= writes_open_q[k] + OPEN_W'(haz_issue_valid && (issue_id == ID_W'(k)))
                            - OPEN_W'(b_take && (b_id == ID_W'(k)));
        fabric_wait_q[k] <= fabric_wait_q[k] + OPEN_W'(haz_issue_valid && (issue_id == ID_W'(k)))
                            - OPEN_W'(fabric_take && (fabric_id == ID_W'(k)));
        link_wait_q[k] <= link_wait_q[k] + OPEN_W'(issue_mirrored && (issue_id == ID_W'(k)))
                          - OPEN_W'(link_take && (link_id == ID_W'(k)));
        link_b_q[k] <= link_take && (link_id == ID_W'(k));
      end
    end
  end

  // register file as it drives the join
  logic [TIME_W-1:0] timeout_q;
  logic              config_q;
  logic              sync_q;
  logic              running_q;

  always_ff @(posedge clk) begin
    timeout_q <= regs_join_timeout;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q  <= 1'b1;
      sync_q    <= 1'b0;
      running_q <= 1'b0;
    end else begin
      config_q  <= (join_regs_status.state == MIRROR_OFF) && join_regs_status.idle;
      sync_q    <= regs_join_cmd.enter_sync;
      running_q <= 1'b1;
    end
  end

  // writes from the overlap check, which waits for the ring and takes the treatment of the cycle
  `GDV_ASSUME(issue_ring_ready, !haz_issue_valid || join_haz_ring_ready[issue_id])
  `GDV_ASSUME(issue_kind, !haz_issue_valid || (haz_issue.kind == kind_expected))
  `GDV_PROVE(sync_apart, !(join_haz_sync && join_haz_broken))

  // the fabric and the link controller answer only bursts they hold
  `GDV_ASSUME(fabric_b_open, !mem_bvalid || (fabric_wait_q[fabric_id] != '0))
  `GDV_ASSUME(link_b_open, !link_bvalid || (link_wait_q[link_id] != '0))

  // commands and MIRROR_TIMEOUT as the register file gives them
  `GDV_ASSUME(command_one, !(regs_join_cmd.enter_off && regs_join_cmd.enter_sync))
  logic sync_allowed;

  assign sync_allowed = (join_regs_status.state != MIRROR_SYNC) && join_regs_status.link_up && join_regs_status.idle;

  `GDV_ASSUME(sync_entry, !regs_join_cmd.enter_sync || sync_allowed)
  `GDV_ASSUME(timeout_in_off, (regs_join_timeout == timeout_q) || (config_q && !sync_q && !regs_join_cmd.enter_sync))

  // one write followed from the check to its B, picked freely
  logic pick;
`ifdef FORMAL
  (* anyseq *) logic pick_free;
  assign pick = pick_free;
`else
  logic pick_q;

  always_ff @(posedge clk) begin
    pick_q <= ($urandom % 8) == 0;
  end

  assign pick = pick_q;
`endif

  logic                          track_q;
  logic         [      ID_W-1:0] track_id_q;
  mirror_kind_e                  track_kind_q;
  logic                          track_persistent_q;
  logic         [   ENTRY_W-1:0] track_entry_q;
  logic         [    TIME_W-1:0] track_timeout_q;
  logic         [    OPEN_W-1:0] b_ahead_q;
  logic         [    OPEN_W-1:0] fabric_ahead_q;
  logic         [    OPEN_W-1:0] link_ahead_q;
  logic                          track_fabric_in_q;
  logic         [AXI_RESP_W-1:0] track_fabric_resp_q;
  logic                          track_link_in_q;
  logic         [AXI_RESP_W-1:0] track_link_resp_q;
  logic         [     AGE_W-1:0] age_q;
  logic         [     AGE_W-1:0] fabric_age_q;
  logic                          ready_held_q;
  logic                          track_start;
  logic                          track_b;
  logic                          track_fabric;
  logic                          track_link;

  assign track_start = haz_issue_valid && pick && !track_q;
  assign track_b = track_q && b_take && (b_id == track_id_q) && (b_ahead_q == '0);
  assign track_fabric = track_q && fabric_take && (fabric_id == track_id_q) && (fabric_ahead_q == '0)
                        && !track_fabric_in_q;
  assign track_link = track_q && link_take && (link_id == track_id_q) && (link_ahead_q == '0) && !track_link_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
    end else if (track_start || track_b) begin
      track_q <= track_start;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      track_id_q         <= issue_id;
      track_kind_q       <= haz_issue.kind;
      track_persistent_q <= haz_issue.aw.persistent;
      track_entry_q      <= haz_issue.entry;
      track_timeout_q    <= regs_join_timeout;
      b_ahead_q          <= writes_open_q[issue_id] - OPEN_W'(b_take && (b_id == issue_id));
      fabric_ahead_q     <= fabric_wait_q[issue_id] - OPEN_W'(fabric_take && (fabric_id == issue_id));
      link_ahead_q       <= link_wait_q[issue_id] - OPEN_W'(link_take && (link_id == issue_id));
      track_fabric_in_q  <= 1'b0;
      track_link_in_q    <= 1'b0;
      age_q              <= AGE_W'(1);
      fabric_age_q       <= '0;
      ready_held_q       <= bmem_bready;
    end else begin
      if (b_take && (b_id == track_id_q) && (b_ahead_q != '0)) begin
        b_ahead_q <= b_ahead_q - 1'b1;
      end
      if (fabric_take && (fabric_id == track_id_q) && (fabric_ahead_q != '0)) begin
        fabric_ahead_q <= fabric_ahead_q - 1'b1;
      end
      if (link_take && (link_id == track_id_q) && (link_ahead_q != '0)) begin
        link_ahead_q <= link_ahead_q - 1'b1;
      end
      if (track_fabric) begin
        track_fabric_in_q   <= 1'b1;
        track_fabric_resp_q <= mem_bresp;
      end
      if (track_link) begin
        track_link_in_q   <= 1'b1;
        track_link_resp_q <= link_bresp;
      end
      age_q        <= age_next(age_q);
      fabric_age_q <= track_fabric ? AGE_W'(1) : (track_fabric_in_q ? age_next(fabric_age_q) : '0);
      ready_held_q <= ready_held_q && bmem_bready;
    end
  end

  // responses the rules allow for the followed write
  logic both_okay;

  assign both_okay = (track_fabric_resp_q == RESP_OKAY) && track_link_in_q && (track_link_resp_q == RESP_OKAY);

  function automatic logic resp_allowed(input logic [AXI_RESP_W-1:0] resp);
    if (track_fabric_resp_q[1]) begin
      return resp == track_fabric_resp_q;
    end else if ((track_fabric_resp_q == RESP_OKAY) && (track_kind_q == KIND_PLAIN)) begin
      return resp == RESP_OKAY;
    end else if ((track_kind_q == KIND_MIRRORED) && both_okay) begin
      return (resp == RESP_OKAY) || (resp == RESP_SLVERR);
    end
    return resp == RESP_SLVERR;
  endfunction

  // per-id order, one B for each write
  `GDV_PROVE(order_b_id, !bmem_bvalid || (bmem_bid < MEM_ID_W'(IDS)))
  `GDV_PROVE(order_b_open, !b_take || (writes_open_q[b_id] != '0))
  `GDV_PROVE(order_free_b, !join_haz_free_valid || b_take)
  `GDV_PROVE(order_after_fabric, !track_b || track_fabric_in_q)
  `GDV_PROVE(order_resp, !track_b || resp_allowed(bmem_bresp))
  logic free_expected;

  assign free_expected = (join_haz_free_valid == track_persistent_q)
                         && (!track_persistent_q || (join_haz_free_entry == track_entry_q));

  `GDV_PROVE(order_free, !track_b || free_expected)

  // a mirrored write is answered OKAY only after both copies were
  `GDV_PROVE(okay_both, !track_b || (track_kind_q != KIND_MIRRORED) || (bmem_bresp != RESP_OKAY) || both_okay)

  // owed link B
  for (genvar k = 0; k < IDS; k++) begin : g_owed
    `GDV_PROVE(owed_bound, OPEN_W'(owed[k]) <= link_wait_q[k] + OPEN_W'(link_b_q[k]))
  end

  // The followed write's B comes at most ANSWER_BOUND cycles after the later of its fabric B and its timeout, as
  // long as the bridge's B ready has been high since the write left the check.
  logic late;

  assign late = track_q && !track_b && ready_held_q && bmem_bready && track_fabric_in_q
                && (fabric_age_q >= AGE_W'(ANSWER_BOUND))
                && ((TIME_W + 1)'(age_q) >= (TIME_W + 1)'(track_timeout_q) + (TIME_W + 1)'(ANSWER_BOUND + 1));

  `GDV_PROVE(answered, !late)

`ifdef FORMAL
  // invariants of the induction
  logic [      ID_W-1:0] out_id;
  logic [AXI_RESP_W-1:0] out_resp;
  logic                  out_persistent;
  logic [   ENTRY_W-1:0] out_entry;
  logic [       IDS-1:0] out_has;
  logic                  track_in_out;
  logic [    OPEN_W-1:0] track_place;

  assign out_id = out_q[OUT_W-1-:ID_W];
  assign out_resp = out_q[OUT_W-1-ID_W-:AXI_RESP_W];
  assign out_persistent = out_q[ENTRY_W];
  assign out_entry = out_q[ENTRY_W-1:0];
  assign track_in_out = out_valid_q && (out_id == track_id_q) && (b_ahead_q == '0);
  assign track_place = b_ahead_q - OPEN_W'(out_valid_q && (out_id == track_id_q));

  always_comb begin
    for (int unsigned k = 0; k < IDS; k++) begin
      out_has[k] = out_valid_q && (out_id == ID_W'(k));
    end
  end

  function automatic logic [SLOT_W-1:0] place(input logic [SLOT_W-1:0] base, input int unsigned offset);
    return SLOT_W'((int'(base) + offset) % SLOTS);
  endfunction

  // join state
  logic [MIRROR_COUNT_W-1:0] outstanding_sum;
  logic [MIRROR_COUNT_W-1:0] owed_sum;
  logic                      owed_none;

  always_comb begin
    outstanding_sum = '0;
    owed_sum        = '0;
    owed_none       = 1'b1;
    for (int unsigned k = 0; k < IDS; k++) begin
      outstanding_sum = outstanding_sum + MIRROR_COUNT_W'(outstanding[k]);
      owed_sum        = owed_sum + MIRROR_COUNT_W'(owed[k]);
      owed_none       = owed_none && (owed[k] == '0);
    end
  end

  logic status_ok;

  assign status_ok = (outstanding_q == outstanding_sum) && (owed_q == owed_sum) && (idle_q == (outstanding_q == '0))
                     && (join_regs_status.state == state_q)
                     && (state_q inside {MIRROR_OFF, MIRROR_SYNC, MIRROR_BROKEN});

  `GDV_PROVE(inv_status, status_ok)
  `GDV_PROVE(inv_sync_owed, (state_q != MIRROR_SYNC) || owed_none)
  // the due cycle is formed from the timeout of the cycle before, from the second cycle after reset
  `GDV_PROVE(inv_due, running_q ? (due_q == now_q + timeout_q) : (state_q == MIRROR_OFF))
  `GDV_PROVE(inv_link_b, !link_valid_q || link_b_q[link_id_q])
  `GDV_PROVE(inv_link_b_one, $countones(link_b_q) <= 1)

  // the followed write is still open
  `GDV_PROVE(inv_track_open, !track_q || (b_ahead_q < writes_open_q[track_id_q]))
  logic out_ok;

  assign out_ok = track_fabric_in_q && (fabric_ahead_q == '0) && (out_persistent == track_persistent_q)
                  && (out_entry == track_entry_q) && resp_allowed(
      out_resp
  );

  `GDV_PROVE(inv_track_out, !track_q || !track_in_out || out_ok)

  // The followed write is settled once its fabric B is in its slot and its link outcome is decided, and so are
  // those of every older write of its id. The round robin turn of its id is counted from the arbiter's mask.
  logic             settled;
  logic [AGE_W-1:0] settled_age;
  logic [   ID_W:0] first;
  logic [ ID_W-1:0] rank;

  always_comb begin
    logic [TIME_W:0] fabric_part;
    logic [TIME_W:0] link_part;
    fabric_part = (TIME_W + 1)'(fabric_age_q) - (TIME_W + 1)'(2);
    link_part = (TIME_W + 1)'(age_q) - (TIME_W + 1)'(track_timeout_q) - (TIME_W + 1)'(2);
    settled     = track_fabric_in_q && (fabric_age_q >= AGE_W'(2))
                  && ((TIME_W + 1)'(age_q) >= (TIME_W + 1)'(track_timeout_q) + (TIME_W + 1)'(2));
    settled_age = AGE_W'((fabric_part < link_part) ? fabric_part : link_part);
    first = '0;
    for (int k = IDS - 1; k >= 0; k--) begin
      if (u_arb.mask_q[k]) begin
        first = (ID_W + 1)'(k);
      end
    end
    rank = ID_W'((int'(track_id_q) + IDS - int'(first)) % IDS);
  end

  `GDV_PROVE(inv_arb_mask, (IDS'(u_arb.mask_q << 1) & ~u_arb.mask_q) == '0)
  `GDV_PROVE(inv_track_age, !track_q || ((track_fabric_in_q == (fabric_age_q != '0)) && (age_q != '0)))

  for (genvar k = 0; k < IDS; k++) begin : g_inv
    // the ring's state under short names
    logic         [COUNT_W-1:0]                 count;
    logic         [ SLOT_W-1:0]                 rd;
    logic         [COUNT_W-1:0]                 queue_count;
    logic         [COUNT_W-1:0]                 ring_owed;
    logic         [COUNT_W-1:0]                 ring_outstanding;
    logic                                       expire;
    logic         [  SLOTS-1:0][    SLOT_W-1:0] queue_slot;
    logic         [  SLOTS-1:0][    TIME_W-1:0] queue_due;
    mirror_kind_e [  SLOTS-1:0]                 kind;
    logic         [  SLOTS-1:0]                 persistent;
    logic         [  SLOTS-1:0][   ENTRY_W-1:0] entry;
    logic         [  SLOTS-1:0]                 fabric_in;
    logic         [  SLOTS-1:0][AXI_RESP_W-1:0] fabric_resp;
    logic         [  SLOTS-1:0]                 link_done;
    logic         [  SLOTS-1:0]                 link_okay;
    logic         [  SLOTS-1:0]                 waiting;

    assign count            = g_ring[k].u_ring.count_q;
    assign rd               = g_ring[k].u_ring.rd_q;
    assign queue_count      = g_ring[k].u_ring.queue_count_q;
    assign ring_owed        = g_ring[k].u_ring.owed_q;
    assign ring_outstanding = g_ring[k].u_ring.outstanding_q;
    assign expire           = g_ring[k].u_ring.expire_q;
    assign queue_slot       = g_ring[k].u_ring.queue_slot_q;
    assign queue_due        = g_ring[k].u_ring.queue_due_q;

    for (genvar i = 0; i < SLOTS; i++) begin : g_slot
      assign kind[i]        = g_ring[k].u_ring.slot_q[i].kind;
      assign persistent[i]  = g_ring[k].u_ring.slot_q[i].persistent;
      assign entry[i]       = g_ring[k].u_ring.slot_q[i].entry;
      assign fabric_in[i]   = g_ring[k].u_ring.slot_q[i].fabric_in;
      assign fabric_resp[i] = g_ring[k].u_ring.slot_q[i].fabric_resp;
      assign link_done[i]   = g_ring[k].u_ring.slot_q[i].link_done;
      assign link_okay[i]   = g_ring[k].u_ring.slot_q[i].link_okay;
      assign waiting[i]     = (kind[i] == KIND_MIRRORED) && !link_done[i];
    end

    logic              config_empty;
    logic              head_ok;
    logic              count_ok;
    logic              fabric_ok;
    logic              queue_ok;
    logic              due_ok;
    logic              track_ok;
    logic [OPEN_W-1:0] fabric_taken;
    logic [OPEN_W-1:0] filled;
    logic [SLOT_W-1:0] queue_head;
    logic              link_here;
    logic              fabric_here;

    assign link_here = link_valid_q && (link_id_q == ID_W'(k));
    assign fabric_here = fabric_valid_q && (fabric_id_q == ID_W'(k));
    assign queue_head = place(g_ring[k].u_ring.queue_next_q, SLOTS - 1);

    // a write of MIRROR_TIMEOUT finds nothing waiting for a link B
    assign config_empty = !config_q || sync_q
                          || ((state_q == MIRROR_OFF) && (ring_outstanding == '0) && (queue_count == '0)
                          && (ring_owed == '0) && !link_here);

    // ring pointers and counts, and the head register against the oldest slot
    assign count_ok = (count <= COUNT_W'(SLOTS)) && (writes_open_q[k] == OPEN_W'(count) + OPEN_W'(out_has[k]))
                      && (g_ring[k].u_ring.ready_q == (count < COUNT_W'(SLOTS)))
                      && (g_ring[k].u_ring.wr_q == place(
        rd, int'(count)
    )) && (g_ring[k].u_ring.rd_next_q == place(
        rd, 1
    ));

    assign head_ok = (count == '0)
                     || ((g_ring[k].u_ring.head_q.kind == kind[rd])
                     && (g_ring[k].u_ring.head_q.persistent == persistent[rd])
                     && (g_ring[k].u_ring.head_q.entry == entry[rd])
                     && (g_ring[k].u_ring.head_q.fabric_in == fabric_in[rd])
                     && (g_ring[k].u_ring.head_q.link_done == link_done[rd])
                     && (!fabric_in[rd] || (g_ring[k].u_ring.head_q.fabric_resp == fabric_resp[rd]))
                     && (!link_done[rd] || (g_ring[k].u_ring.head_q.link_okay == link_okay[rd])));

    always_comb begin
      logic [ SLOT_W-1:0] slot;
      logic [COUNT_W-1:0] waiting_count;
      logic [COUNT_W-1:0] queue_pos;
      logic [ TIME_W-1:0] due_left;
      logic [ TIME_W-1:0] due_last;

      // slots whose fabric B was taken come first
      fabric_taken = OPEN_W'(count) - fabric_wait_q[k];
      filled = fabric_taken - OPEN_W'(fabric_here);
      fabric_ok = (fabric_wait_q[k] <= OPEN_W'(count)) && (fabric_taken >= OPEN_W'(fabric_here))
                  && (g_ring[k].u_ring.fabric_q == place(rd, int'(filled)));
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (i < count) begin
          fabric_ok = fabric_ok && (fabric_in[place(rd, i)] == (OPEN_W'(i) < filled));
        end
      end

      // the link queue holds the waiting mirrored slots in ring order
      queue_ok = (queue_count <= count) &&
          (g_ring[k].u_ring.queue_next_q == place(g_ring[k].u_ring.queue_wr_q, SLOTS + 1 - int'(queue_count))) &&
          (OPEN_W'(ring_owed) + OPEN_W'(queue_count) == OPEN_W'(ring_outstanding) + OPEN_W'(link_here)) &&
          ((ring_owed == '0) || (queue_count == '0)) && (OPEN_W'(ring_outstanding) == link_wait_q[k]) &&
          (!expire || (queue_count != '0));
      if (queue_count != '0) begin
        queue_ok = queue_ok && (g_ring[k].u_ring.queue_head_slot_q == queue_slot[queue_head])
                   && (g_ring[k].u_ring.queue_head_due_q == queue_due[queue_head])
                   && (expire == (g_ring[k].u_ring.queue_head_due_q == now_q - 1'b1));
      end
      waiting_count = '0;
      for (int unsigned i = 0; i < SLOTS; i++) begin
        slot = place(rd, i);
        if ((i < count) && waiting[slot]) begin
          queue_ok = queue_ok && (waiting_count < queue_count) &&
              (queue_slot[place(queue_head, int'(waiting_count))] == slot);
          waiting_count = waiting_count + 1'b1;
        end
      end
      queue_ok = queue_ok && (waiting_count == queue_count);

      // dues rise along the queue and lie within MIRROR_TIMEOUT
      due_ok   = 1'b1;
      due_last = '0;
      for (int unsigned i = 0; i < SLOTS; i++) begin
        due_left = queue_due[place(queue_head, i)] - now_q + 1'b1;
        if (i < queue_count) begin
          due_ok   = due_ok && (due_left <= regs_join_timeout) && (due_left >= due_last);
          due_last = due_left;
        end
      end

      // the followed write in its ring, and the writes of its id ahead of it still waiting for a link B
      track_ok  = 1'b1;
      queue_pos = '0;
      for (int unsigned i = 0; i < SLOTS; i++) begin
        slot = place(rd, i);
        due_left = queue_due[place(queue_head, int'(queue_pos))] - now_q + 1'b1;
        if ((OPEN_W'(i) <= track_place) && (i < count) && waiting[slot]) begin
          track_ok = track_ok && (track_timeout_q == regs_join_timeout)
                     && ((TIME_W + 1)'(due_left) + (TIME_W + 1)'(age_q) <= (TIME_W + 1)'(track_timeout_q) + 1'b1);
          if (OPEN_W'(i) < track_place) begin
            queue_pos = queue_pos + 1'b1;
          end
        end
      end
      slot = place(rd, int'(track_place));
      if (!track_q || (track_id_q != ID_W'(k)) || track_in_out) begin
        track_ok = 1'b1;
      end else begin
        track_ok = track_ok && (track_place < OPEN_W'(count)) && (kind[slot] == track_kind_q)
                   && (persistent[slot] == track_persistent_q) && (entry[slot] == track_entry_q)
                   && (track_fabric_in_q == (track_place < fabric_taken))
                   && ((track_place < filled) == (fabric_age_q >= AGE_W'(2)))
                   && (fabric_ahead_q == ((track_place < fabric_taken) ? '0 : track_place - fabric_taken))
                   && (!(track_place < filled) || (fabric_resp[slot] == track_fabric_resp_q))
                   && (!((track_place == filled) && fabric_here) || (fabric_resp_q == track_fabric_resp_q));
        if ((kind[slot] == KIND_MIRRORED) && link_done[slot]) begin
          track_ok = track_ok && (!link_okay[slot] || (track_link_in_q && (track_link_resp_q == RESP_OKAY)));
        end
        if (waiting[slot]) begin
          if (track_link_in_q) begin
            track_ok = track_ok && (queue_pos == '0) && (ring_owed == '0) && link_here
                       && (link_resp_q == track_link_resp_q) && (link_ahead_q == '0);
          end else begin
            track_ok = track_ok && (32'(link_ahead_q) + 32'(link_here) == 32'(ring_owed) + 32'(queue_pos));
          end
          track_ok = track_ok &&
              (queue_due[place(queue_head, int'(queue_pos))] == now_q - TIME_W'(age_q) + track_timeout_q);
        end

        // once settled, every cycle either pops the id or brings its turn closer
        if (settled && ready_held_q) begin
          track_ok = track_ok && (32'(IDS) * 32'(track_place) + 32'(rank) + 32'(settled_age) <= 32'(IDS * SLOTS - 1));
        end
      end
    end

    `GDV_PROVE(inv_config, config_empty)
    `GDV_PROVE(inv_ring_count, count_ok && head_ok)
    `GDV_PROVE(inv_ring_fabric, fabric_ok)
    `GDV_PROVE(inv_link_queue, queue_ok)
    `GDV_PROVE(inv_link_due, due_ok)
    `GDV_PROVE(inv_track_ring, track_ok)
  end
`endif

endmodule

bind gdv_mirror_join gdv_mirror_join_prop u_prop (.*);
