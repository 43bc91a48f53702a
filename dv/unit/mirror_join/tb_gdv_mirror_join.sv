module tb_gdv_mirror_join;
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;

  localparam int unsigned IDS = MIRROR_IDS;
  localparam int unsigned ID_W = MIRROR_ID_W;
  localparam int unsigned SLOTS = MIRROR_RING_SLOTS;
  localparam int unsigned ENTRIES = MIRROR_ENTRIES;
  localparam int unsigned PHASES = 30;
  localparam int unsigned PROFILES = 6;
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int unsigned DRAIN_LIMIT = 50_000;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned PER_MILLE = 1000;
  localparam int unsigned COMMAND_GAP = 2;
  localparam int unsigned LONG_TIMEOUT = 5000;

  typedef enum int {
    STATE_OFF,
    STATE_SYNC,
    STATE_BROKEN
  } state_e;

  typedef enum int {
    LINK_WAIT,
    LINK_OKAY,
    LINK_BAD,
    LINK_FAILED
  } link_e;

  // a write as the reference follows it
  typedef struct {
    int unsigned           id;
    mirror_kind_e          kind;
    bit                    persistent;
    int unsigned           entry;
    int unsigned           issued;
    bit                    fabric_in;
    logic [AXI_RESP_W-1:0] fabric_resp;
    link_e                 link;
    bit                    complete;
    int unsigned           done;
  } write_t;

  // a b that the fabric or the link controller will return
  typedef struct {
    int unsigned           due;
    logic [AXI_RESP_W-1:0] resp;
  } reply_t;

  // traffic knobs of a phase, rates per mille
  typedef struct {
    int unsigned issue_rate;
    int unsigned persistent_rate;
    int unsigned hot_rate;
    int unsigned fabric_min;
    int unsigned fabric_max;
    int unsigned link_min;
    int unsigned link_max;
    int unsigned fabric_error_rate;
    int unsigned link_error_rate;
    int unsigned hang_rate;
    int unsigned hang_max;
    int unsigned down_rate;
    int unsigned up_rate;
    int unsigned bready_rate;
    int unsigned off_rate;
    int unsigned sync_rate;
    int unsigned timeout_rate;
    int unsigned reset_rate;
  } knobs_t;

  // dut ports
  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  logic                                  haz_issue_valid = 1'b0;
  mirror_issue_t                         haz_issue = '0;
  logic                                  join_haz_sync;
  logic                                  join_haz_broken;
  logic           [             IDS-1:0] join_haz_ring_ready;
  logic                                  join_haz_free_valid;
  logic           [  MIRROR_ENTRY_W-1:0] join_haz_free_entry;
  logic                                  mem_bvalid = 1'b0;
  logic                                  mem_bready;
  logic           [        MEM_ID_W-1:0] mem_bid = '0;
  logic           [      AXI_RESP_W-1:0] mem_bresp = '0;
  logic                                  link_bvalid = 1'b0;
  logic                                  link_bready;
  logic           [       LINK_ID_W-1:0] link_bid = '0;
  logic           [      AXI_RESP_W-1:0] link_bresp = '0;
  logic                                  bmem_bvalid;
  logic                                  bmem_bready = 1'b0;
  logic           [        MEM_ID_W-1:0] bmem_bid;
  logic           [      AXI_RESP_W-1:0] bmem_bresp;
  logic                                  mirror_link_up = 1'b0;
  mirror_cmd_t                           regs_join_cmd = '0;
  logic           [MIRROR_TIMEOUT_W-1:0] regs_join_timeout = MIRROR_TIMEOUT_RESET;
  mirror_status_t                        join_regs_status;
  mirror_event_t                         join_regs_event;

  always #5 clk = !clk;

  gdv_mirror_join u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .haz_issue_valid    (haz_issue_valid),
      .haz_issue          (haz_issue),
      .join_haz_sync      (join_haz_sync),
      .join_haz_broken    (join_haz_broken),
      .join_haz_ring_ready(join_haz_ring_ready),
      .join_haz_free_valid(join_haz_free_valid),
      .join_haz_free_entry(join_haz_free_entry),
      .mem_bvalid         (mem_bvalid),
      .mem_bready         (mem_bready),
      .mem_bid            (mem_bid),
      .mem_bresp          (mem_bresp),
      .link_bvalid        (link_bvalid),
      .link_bready        (link_bready),
      .link_bid           (link_bid),
      .link_bresp         (link_bresp),
      .bmem_bvalid        (bmem_bvalid),
      .bmem_bready        (bmem_bready),
      .bmem_bid           (bmem_bid),
      .bmem_bresp         (bmem_bresp),
      .mirror_link_up     (mirror_link_up),
      .regs_join_cmd      (regs_join_cmd),
      .regs_join_timeout  (regs_join_timeout),
      .join_regs_status   (join_regs_status),
      .join_regs_event    (join_regs_event)
  );

  // testbench state
  knobs_t                          knobs;
  int unsigned                     errors = 0;
  int unsigned                     cycle = 0;
  int unsigned                     reset_left = 0;
  bit                              in_reset = 1'b1;

  // reference
  state_e                          state = STATE_OFF;
  bit                              link_up_reg = 1'b0;
  write_t                          book                         [int unsigned];
  int unsigned                     serial = 0;
  int unsigned                     order                        [IDS]          [$];
  int unsigned                     waiting                      [IDS]          [$];
  int unsigned                     owed                         [IDS];
  int unsigned                     outstanding                  [IDS];
  bit                              fabric_pending = 1'b0;
  int unsigned                     fabric_pending_id;
  logic           [AXI_RESP_W-1:0] fabric_pending_resp;
  bit                              link_pending = 1'b0;
  int unsigned                     link_pending_id;
  logic           [AXI_RESP_W-1:0] link_pending_resp;
  bit                              out_valid = 1'b0;
  int unsigned                     out_serial;
  int unsigned                     last_load                    [IDS];
  int unsigned                     passed                       [IDS];
  bit                              must_load = 1'b0;
  bit                              loadable_before              [IDS];
  mirror_status_t                  status_expected;

  // environment: fabric, link controller, table entries and firmware
  reply_t                          fabric_replies               [IDS]          [$];
  reply_t                          link_replies                 [IDS]          [$];
  int unsigned                     entry_pool                   [  $];
  bit                              fabric_taken = 1'b0;
  bit                              link_taken = 1'b0;
  int unsigned                     hang_until = 0;
  bit                              fabric_hold                  [IDS];
  int unsigned                     command_wait = 0;
  bit                              timeout_write = 1'b0;
  int unsigned                     timeout_value;
  int                              force_link = -1;
  logic           [AXI_RESP_W-1:0] force_link_resp = RESP_OKAY;
  bit                              force_link_resp_valid = 1'b0;
  int                              force_fabric = -1;
  bit                              force_down = 1'b0;
  bit                              force_off = 1'b0;
  int                              force_issue = -1;
  bit                              force_persistent = 1'b1;

  // cases reached
  int unsigned                     issues = 0;
  int unsigned                     answered = 0;
  int unsigned                     discarded = 0;
  int unsigned                     broken_in_sync = 0;
  int unsigned                     first_cycle_issues = 0;
  int unsigned                     kind_count                   [  3];
  int unsigned                     cause_link_err = 0;
  int unsigned                     cause_timeout = 0;
  int unsigned                     cause_link_down = 0;
  int unsigned                     stale_timeouts = 0;
  int unsigned                     link_in_down_break = 0;
  int unsigned                     link_in_timeout_break = 0;
  int unsigned                     link_in_own_expiry = 0;
  int unsigned                     link_in_own_stale_expiry = 0;
  int unsigned                     off_in_break = 0;
  int unsigned                     issue_in_break = 0;
  int unsigned                     same_write_fill = 0;
  int unsigned                     owed_drops = 0;
  int unsigned                     two_heads = 0;
  int unsigned                     expiry_timeout0 = 0;
  int unsigned                     expiry_timeout1 = 0;
  int unsigned                     ring_full = 0;
  int unsigned                     okay_mirrored = 0;
  int unsigned                     slverr_broken = 0;
  int unsigned                     slverr_failed = 0;
  int unsigned                     slverr_link = 0;
  int unsigned                     fabric_error_mirrored = 0;
  int unsigned                     resets = 0;

  function automatic bit chance(input int unsigned rate);
    return $urandom_range(PER_MILLE - 1) < rate;
  endfunction

  function automatic void report_error(input string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // response rules of the specification; a fabric EXOKAY counts as an error and is answered SLVERR
  function automatic logic [AXI_RESP_W-1:0] expected_resp(input write_t w);
    if ((w.fabric_resp == RESP_SLVERR) || (w.fabric_resp == RESP_DECERR)) return w.fabric_resp;
    if (w.fabric_resp != RESP_OKAY) return RESP_SLVERR;
    if (w.kind == KIND_PLAIN) return RESP_OKAY;
    if ((w.kind == KIND_MIRRORED) && (w.link == LINK_OKAY)) return RESP_OKAY;
    return RESP_SLVERR;
  endfunction

  function automatic bit expected_missed(input write_t w);
    if (w.kind == KIND_BROKEN) return 1'b1;
    return (w.kind == KIND_MIRRORED) && ((w.link != LINK_OKAY) || (w.fabric_resp != RESP_OKAY));
  endfunction

  function automatic void settle(input int unsigned s);
    if (!book[s].complete && book[s].fabric_in && ((book[s].kind != KIND_MIRRORED) || (book[s].link != LINK_WAIT)))
    begin
      book[s].complete = 1'b1;
      book[s].done     = cycle;
    end
  endfunction

  // oldest write of an id not yet in the output register
  function automatic int head_of(input int unsigned k);
    foreach (order[k][j]) begin
      if (!(out_valid && (order[k][j] == out_serial))) return int'(order[k][j]);
    end
    return -1;
  endfunction

  function automatic int unsigned total(input int unsigned counts[IDS]);
    int unsigned sum = 0;
    foreach (counts[k]) sum += counts[k];
    return sum;
  endfunction

  function automatic void model_reset();
    discarded += book.size();
    book.delete();
    for (int unsigned k = 0; k < IDS; k++) begin
      order[k].delete();
      waiting[k].delete();
      owed[k]        = 0;
      outstanding[k] = 0;
      last_load[k]   = 0;
      passed[k]      = 0;
      fabric_replies[k].delete();
      link_replies[k].delete();
      fabric_hold[k] = 1'b0;
    end
    entry_pool.delete();
    for (int unsigned e = 0; e < ENTRIES; e++) entry_pool.push_back(e);
    entry_pool.shuffle();
    state           = STATE_OFF;
    link_up_reg     = 1'b0;
    fabric_pending  = 1'b0;
    link_pending    = 1'b0;
    out_valid       = 1'b0;
    must_load       = 1'b0;
    fabric_taken    = 1'b0;
    link_taken      = 1'b0;
    hang_until      = 0;
    command_wait    = 0;
    status_expected = '{state: MIRROR_OFF, link_up: 1'b0, outstanding: '0, owed: '0, idle: 1'b1};
  endfunction

  // One cycle of the reference, on the inputs and outputs of the cycle. A link or fabric B handshaken in cycle t is
  // matched in t + 1. The output register may load a write from the cycle it completes, and must load one when a
  // head has been complete for a cycle and the register is free.
  function automatic void model_cycle();
    bit            expire        [IDS];
    bit            any_expire;
    bit            link_bad;
    int            matched;
    mirror_cause_t cause;
    bit            break_now;
    bit            sync_now;
    bit            new_load;
    int            loaded_id;
    int            heads;
    int            fabric_serial;

    // status and ring readies from flops
    if (join_regs_status !== status_expected) begin
      report_error($sformatf("status %p, expected %p", join_regs_status, status_expected));
    end
    for (int unsigned k = 0; k < IDS; k++) begin
      int unsigned held;
      held = (bmem_bvalid && (bmem_bid == MEM_ID_W'(k))) ? 1 : 0;
      if ((order[k].size() < SLOTS) && !join_haz_ring_ready[k]) begin
        report_error($sformatf("ring %0d not ready with %0d writes unanswered", k, order[k].size()));
      end
      if ((order[k].size() - held >= SLOTS) && join_haz_ring_ready[k]) begin
        report_error($sformatf("ring %0d ready when full", k));
      end
      if (!join_haz_ring_ready[k]) ring_full++;
    end

    // expiry, judged before this cycle's link B is matched
    any_expire = 1'b0;
    for (int unsigned k = 0; k < IDS; k++) begin
      expire[k]  = (waiting[k].size() != 0) && (book[waiting[k][0]].issued + int'(regs_join_timeout) + 1 == cycle);
      any_expire = any_expire || expire[k];
    end

    // link B handshaken in the previous cycle: an owed one is dropped
    link_bad = 1'b0;
    matched  = -1;
    if (link_pending) begin
      int unsigned k = link_pending_id;
      if (owed[k] != 0) begin
        owed[k]--;
        owed_drops++;
      end else if (waiting[k].size() != 0) begin
        int unsigned s = waiting[k].pop_front();
        book[s].link = (link_pending_resp == RESP_OKAY) ? LINK_OKAY : LINK_BAD;
        link_bad = (link_pending_resp != RESP_OKAY);
        matched = int'(k);
        settle(s);
        if (fabric_pending && (fabric_pending_id == k) && (head_fabric(k) == int'(s))) same_write_fill++;
      end else begin
        report_error($sformatf("link B of ID %0d with no burst waiting", k));
      end
    end

    // break
    sync_now = (state == STATE_SYNC);
    cause = '{link_err: sync_now && link_bad, timeout: sync_now && any_expire, link_down: sync_now && !link_up_reg};
    break_now = cause.link_err || cause.timeout || cause.link_down;

    if (join_haz_sync !== (sync_now && !break_now)) report_error($sformatf("join_haz_sync %b", join_haz_sync));
    if (join_haz_broken !== ((state == STATE_BROKEN) || break_now)) begin
      report_error($sformatf("join_haz_broken %b", join_haz_broken));
    end
    if (join_regs_event.cause !== cause) begin
      report_error($sformatf("break causes %b, expected %b", join_regs_event.cause, cause));
    end
    if (join_regs_event.stale_timeout !== (!sync_now && any_expire)) begin
      report_error($sformatf("stale timeout %b", join_regs_event.stale_timeout));
    end

    // cases reached
    if (cause.link_err) cause_link_err++;
    if (cause.timeout) cause_timeout++;
    if (cause.link_down) cause_link_down++;
    if (!sync_now && any_expire) stale_timeouts++;
    if ((matched >= 0) && cause.link_down) link_in_down_break++;
    if ((matched >= 0) && cause.timeout) link_in_timeout_break++;
    if ((matched >= 0) && expire[matched]) begin
      if (sync_now) link_in_own_expiry++;
      else link_in_own_stale_expiry++;
    end
    if (break_now && regs_join_cmd.enter_off) off_in_break++;
    if (break_now && haz_issue_valid && haz_issue.aw.persistent) issue_in_break++;
    for (int unsigned k = 0; k < IDS; k++) begin
      if (expire[k] && (regs_join_timeout == 0)) expiry_timeout0++;
      if (expire[k] && (regs_join_timeout == 1)) expiry_timeout1++;
    end

    // the break or an expiry fails every write still waiting for its link B
    for (int unsigned k = 0; k < IDS; k++) begin
      if (break_now || expire[k]) begin
        foreach (waiting[k][j]) begin
          book[waiting[k][j]].link = LINK_FAILED;
          settle(waiting[k][j]);
        end
        owed[k] += waiting[k].size();
        waiting[k].delete();
      end
    end

    // write leaving the overlap check
    if (haz_issue_valid) begin
      int unsigned  k = haz_issue.aw.id;
      mirror_kind_e kind;
      kind = KIND_PLAIN;
      if (haz_issue.aw.persistent && sync_now && !break_now) kind = KIND_MIRRORED;
      else if (haz_issue.aw.persistent && ((state == STATE_BROKEN) || break_now)) kind = KIND_BROKEN;
      if (haz_issue.kind != kind)
        report_error($sformatf("issue of kind %s, expected %s", haz_issue.kind.name(), kind.name()));
      book[serial] = '{
          id: k,
          kind: haz_issue.kind,
          persistent: haz_issue.aw.persistent,
          entry: haz_issue.entry,
          issued: cycle,
          fabric_in: 1'b0,
          fabric_resp: RESP_OKAY,
          link: LINK_WAIT,
          complete: 1'b0,
          done: 0
      };
      order[k].push_back(serial);
      if (haz_issue.kind == KIND_MIRRORED) begin
        waiting[k].push_back(serial);
        outstanding[k]++;
      end
      serial++;
      issues++;
      kind_count[haz_issue.kind]++;
    end

    // fabric B handshaken in the previous cycle fills the oldest write of its id without one
    if (fabric_pending) begin
      fabric_serial = head_fabric(fabric_pending_id);
      if (fabric_serial < 0) begin
        report_error($sformatf("fabric B of ID %0d with no write waiting", fabric_pending_id));
      end else begin
        book[fabric_serial].fabric_in   = 1'b1;
        book[fabric_serial].fabric_resp = fabric_pending_resp;
        settle(fabric_serial);
      end
    end

    // output register: a new write appears only after the register was free
    new_load  = bmem_bvalid && !out_valid;
    loaded_id = -1;
    if (out_valid && !bmem_bvalid) report_error("B to the bridge withdrawn before its handshake");
    if (must_load && !new_load) report_error("a complete write was held back with the B channel free");
    if (new_load) begin
      int          h;
      int unsigned k;
      k = bmem_bid;
      h = (k < IDS) ? head_of(k) : -1;
      if (h < 0) begin
        report_error($sformatf("B of ID %0d with no write unanswered", bmem_bid));
      end else if (!book[h].complete || (book[h].done > cycle - 1)) begin
        report_error($sformatf("B of ID %0d before its write was complete", k));
      end else begin
        out_valid    = 1'b1;
        out_serial   = h;
        last_load[k] = cycle - 1;
        loaded_id    = int'(k);
      end
    end
    for (int unsigned k = 0; k < IDS; k++) begin
      if (loaded_id == int'(k)) begin
        passed[k] = 0;
      end else if (new_load && loadable_before[k]) begin
        passed[k]++;
        if (passed[k] >= IDS) report_error($sformatf("ID %0d passed over %0d times", k, passed[k]));
      end
    end
    if (out_valid) begin
      write_t w = book[out_serial];
      if ((bmem_bid !== MEM_ID_W'(w.id)) || (bmem_bresp !== expected_resp(w))) begin
        report_error($sformatf(
                     "B id %0d resp %0d, expected id %0d resp %0d (kind %s link %s fabric %0d)",
                     bmem_bid,
                     bmem_bresp,
                     w.id,
                     expected_resp(
                         w
                     ),
                     w.kind.name(),
                     w.link.name(),
                     w.fabric_resp
                     ));
      end
    end

    // handshake to the bridge, its table free and MIRROR_MISSED
    if (bmem_bvalid && bmem_bready && out_valid) begin
      write_t w = book[out_serial];
      if (join_haz_free_valid !== w.persistent) report_error("table free does not follow the B handshake");
      if (w.persistent && (join_haz_free_entry !== MIRROR_ENTRY_W'(w.entry))) report_error("wrong table entry freed");
      if (join_regs_event.missed !== expected_missed(w)) begin
        report_error($sformatf("missed %b for a %s write", join_regs_event.missed, w.kind.name()));
      end
      if ((w.kind == KIND_MIRRORED) && (expected_resp(w) == RESP_OKAY)) okay_mirrored++;
      if (w.kind == KIND_BROKEN) slverr_broken++;
      if ((w.kind == KIND_BROKEN) && (state == STATE_SYNC)) broken_in_sync++;
      if ((w.kind == KIND_MIRRORED) && (w.link == LINK_FAILED)) slverr_failed++;
      if ((w.kind == KIND_MIRRORED) && (w.link == LINK_BAD)) slverr_link++;
      if ((w.kind == KIND_MIRRORED) && (w.link == LINK_OKAY) && (w.fabric_resp != RESP_OKAY)) begin
        fabric_error_mirrored++;
      end
      if (w.persistent) entry_pool.push_back(w.entry);
      void'(order[w.id].pop_front());
      book.delete(out_serial);
      out_valid = 1'b0;
      answered++;
    end else begin
      if (join_haz_free_valid) report_error("table free without a B handshake");
      if (join_regs_event.missed) report_error("missed without a B handshake");
    end

    // heads that must be loaded next cycle if the register is free
    heads = 0;
    for (int unsigned k = 0; k < IDS; k++) begin
      int h = head_of(k);
      loadable_before[k] = (h >= 0) && book[h].complete && (book[h].done + 1 <= cycle) && (last_load[k] + 1 <= cycle);
      if (loadable_before[k]) heads++;
    end
    if (heads >= 2) two_heads++;
    must_load = (heads != 0) && (!bmem_bvalid || bmem_bready);

    // b handshakes of this cycle, matched in the next
    fabric_pending = mem_bvalid && mem_bready;
    if (fabric_pending) begin
      fabric_pending_id   = mem_bid;
      fabric_pending_resp = mem_bresp;
    end
    link_pending = link_bvalid && link_bready;
    if (link_pending) begin
      link_pending_id   = link_bid;
      link_pending_resp = link_bresp;
      if (outstanding[link_bid] == 0) report_error("link B with no burst outstanding");
      else outstanding[link_bid]--;
    end

    // state of the next cycle
    if (regs_join_cmd.enter_off) state = STATE_OFF;
    else if (regs_join_cmd.enter_sync) state = STATE_SYNC;
    else if (break_now) state = STATE_BROKEN;
    link_up_reg = mirror_link_up;

    status_expected = '{
        state: mirror_state_e'(state),
        link_up: link_up_reg,
        outstanding: MIRROR_COUNT_W'(total(outstanding)),
        owed: MIRROR_COUNT_W'(total(owed)),
        idle: total(outstanding) == 0
    };
  endfunction

  // oldest write of an id still without its fabric B
  function automatic int head_fabric(input int unsigned k);
    foreach (order[k][j]) begin
      if (!book[order[k][j]].fabric_in) return int'(order[k][j]);
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_cycle();
      environment_cycle();
    end
    cycle++;
  end

  // handshakes seen by the fabric and the link controller
  function automatic void environment_cycle();
    if (mem_bvalid && mem_bready) begin
      void'(fabric_replies[mem_bid].pop_front());
    end
    if (link_bvalid && link_bready) begin
      void'(link_replies[link_bid].pop_front());
    end
    fabric_taken = mem_bvalid && mem_bready;
    link_taken   = link_bvalid && link_bready;
  endfunction

  function automatic logic [AXI_RESP_W-1:0] random_resp(input int unsigned error_rate);
    if (!chance(error_rate)) return RESP_OKAY;
    case ($urandom_range(
        9
    ))
      0: return RESP_EXOKAY;
      1, 2, 3: return RESP_DECERR;
      default: return RESP_SLVERR;
    endcase
  endfunction

  // a B comes two cycles after its write left the check at the earliest, as its AW goes out in the next cycle
  function automatic int unsigned due_after(input reply_t replies[$], input int unsigned lo, input int unsigned hi);
    int unsigned due = cycle + ((lo < 2) ? 2 : lo) + $urandom_range((hi > lo) ? hi - lo : 0);
    if ((replies.size() != 0) && (replies[$].due > due)) due = replies[$].due;
    return due;
  endfunction

  function automatic int unsigned random_timeout();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 1;
      2, 3: return $urandom_range(8, 2);
      4, 5, 6: return $urandom_range(60, 9);
      7, 8: return $urandom_range(400, 61);
      default: return LONG_TIMEOUT;
    endcase
  endfunction

  // inputs of one cycle, driven after the falling edge
  task automatic drive_cycle();
    int unsigned candidates[$];
    int          k;

    @(negedge clk);
    if (reset_left != 0) begin
      rst_n             = 1'b0;
      in_reset          = 1'b1;
      haz_issue_valid   = 1'b0;
      mem_bvalid        = 1'b0;
      link_bvalid       = 1'b0;
      regs_join_cmd     = '0;
      regs_join_timeout = MIRROR_TIMEOUT_RESET;
      timeout_write     = 1'b0;
      reset_left--;
      return;
    end
    if (in_reset) begin
      rst_n    = 1'b1;
      in_reset = 1'b0;
      resets++;
      if (join_haz_ring_ready[0]) first_cycle_issues++;
      force_issue = 0;
    end

    // write leaving the check, with the treatment of this cycle
    haz_issue_valid = 1'b0;
    candidates.delete();
    for (int unsigned id = 0; id < IDS; id++) begin
      if (join_haz_ring_ready[id]) candidates.push_back(id);
    end
    k = -1;
    if ((force_issue >= 0) && join_haz_ring_ready[force_issue]) begin
      k = force_issue;
      force_issue = -1;
    end else if ((force_issue < 0) && (candidates.size() != 0) && chance(knobs.issue_rate)) begin
      k = chance(knobs.hot_rate) ? 0 : int'(candidates[$urandom_range(candidates.size()-1)]);
      if (!join_haz_ring_ready[k]) k = -1;
    end
    if (k >= 0) begin
      bit           persistent;
      mirror_kind_e kind;
      persistent = (force_persistent || chance(knobs.persistent_rate)) && (entry_pool.size() != 0);
      kind = KIND_PLAIN;
      if (persistent && join_haz_sync) kind = KIND_MIRRORED;
      else if (persistent && join_haz_broken) kind = KIND_BROKEN;
      haz_issue_valid = 1'b1;
      haz_issue = '{
          aw: '{
              id: MEM_ID_W'(k),
              addr: MEM_ADDR_W'({$urandom, $urandom}),
              len: AXI_LEN_W'($urandom_range(3)),
              size: MEM_AXI_SIZE,
              burst: AXI_BURST_INCR,
              persistent: persistent
          },
          kind: kind,
          entry: persistent ? MIRROR_ENTRY_W'(entry_pool.pop_front()) : MIRROR_ENTRY_W'($urandom)
      };
      fabric_replies[k].push_back('{due: due_after(fabric_replies[k], knobs.fabric_min, knobs.fabric_max),
                                  resp: random_resp(knobs.fabric_error_rate)});
      if (kind == KIND_MIRRORED) begin
        link_replies[k].push_back('{due: due_after(link_replies[k], knobs.link_min, knobs.link_max),
                                  resp: mirror_link_up ? random_resp(knobs.link_error_rate) : RESP_SLVERR});
      end
    end

    // fabric B in per-id order
    if (!(mem_bvalid && !fabric_taken)) begin
      mem_bvalid = 1'b0;
      candidates.delete();
      for (int unsigned id = 0; id < IDS; id++) begin
        if ((fabric_replies[id].size() != 0) && !fabric_hold[id]
            && ((fabric_replies[id][0].due <= cycle) || (force_fabric == int'(id)))) begin
          candidates.push_back(id);
        end
      end
      if (force_fabric >= 0) begin
        candidates.delete();
        if (fabric_replies[force_fabric].size() != 0) candidates.push_back(force_fabric);
        force_fabric = -1;
      end
      if (candidates.size() != 0) begin
        k          = candidates[$urandom_range(candidates.size()-1)];
        mem_bvalid = 1'b1;
        mem_bid    = MEM_ID_W'(k);
        mem_bresp  = fabric_replies[k][0].resp;
      end
    end

    // link B in per-id order, none while the controller hangs
    if (chance(knobs.hang_rate)) hang_until = cycle + $urandom_range(knobs.hang_max, 1);
    if (!(link_bvalid && !link_taken)) begin
      link_bvalid = 1'b0;
      candidates.delete();
      if (cycle >= hang_until) begin
        for (int unsigned id = 0; id < IDS; id++) begin
          if ((link_replies[id].size() != 0) && (link_replies[id][0].due <= cycle)) candidates.push_back(id);
        end
      end
      if (force_link >= 0) begin
        candidates.delete();
        if (link_replies[force_link].size() != 0) candidates.push_back(force_link);
        if (force_link_resp_valid && (candidates.size() != 0)) link_replies[force_link][0].resp = force_link_resp;
        force_link = -1;
        force_link_resp_valid = 1'b0;
      end
      if (candidates.size() != 0) begin
        k           = candidates[$urandom_range(candidates.size()-1)];
        link_bvalid = 1'b1;
        link_bid    = LINK_ID_W'(k);
        link_bresp  = link_replies[k][0].resp;
      end
    end

    // the link controller answers every burst it holds with SLVERR once the link goes down
    if (mirror_link_up && (force_down || chance(knobs.down_rate))) begin
      mirror_link_up = 1'b0;
      for (int unsigned id = 0; id < IDS; id++) begin
        foreach (link_replies[id][j]) begin
          if (!(link_bvalid && (link_bid == id) && (j == 0))) link_replies[id][j].resp = RESP_SLVERR;
        end
      end
    end else if (!mirror_link_up && !force_down && chance(knobs.up_rate)) begin
      mirror_link_up = 1'b1;
    end
    force_down = 1'b0;

    // firmware commands, as the register file checks them, at most one an APB write; MIRROR_TIMEOUT comes from a
    // register loaded at the end of the write's access cycle
    regs_join_cmd = '0;
    if (timeout_write) regs_join_timeout = MIRROR_TIMEOUT_W'(timeout_value);
    timeout_write = 1'b0;
    if (command_wait != 0) begin
      command_wait--;
    end else if (force_off || chance(knobs.off_rate)) begin
      regs_join_cmd.enter_off = 1'b1;
      command_wait = COMMAND_GAP;
    end else if ((join_regs_status.state != MIRROR_SYNC) && join_regs_status.link_up && join_regs_status.idle && chance(
            knobs.sync_rate
        )) begin
      regs_join_cmd.enter_sync = 1'b1;
      command_wait = COMMAND_GAP;
    end else if ((join_regs_status.state == MIRROR_OFF) && join_regs_status.idle && chance(knobs.timeout_rate)) begin
      timeout_write = 1'b1;
      timeout_value = random_timeout();
      command_wait  = COMMAND_GAP;
    end
    force_off   = 1'b0;

    bmem_bready = chance(knobs.bready_rate);

    if (chance(knobs.reset_rate)) reset_left = $urandom_range(3, 1);
  endtask

  task automatic run_cycles(input int unsigned count);
    repeat (count) drive_cycle();
  endtask

  function automatic knobs_t quiet_knobs();
    return
    '{
        issue_rate: 0,
        persistent_rate: 0,
        hot_rate: 0,
        fabric_min: 2,
        fabric_max: 6,
        link_min: 2,
        link_max: 6,
        fabric_error_rate: 0,
        link_error_rate: 0,
        hang_rate: 0,
        hang_max: 1,
        down_rate: 0,
        up_rate: PER_MILLE,
        bready_rate: PER_MILLE,
        off_rate: 0,
        sync_rate: 0,
        timeout_rate: 0,
        reset_rate: 0
    }
    ;
  endfunction

  function automatic knobs_t phase_knobs(input int unsigned profile);
    knobs_t phase = quiet_knobs();
    case (profile)
      // mirrored traffic with links that keep up
      0: begin
        phase.issue_rate        = 600;
        phase.persistent_rate   = 800;
        phase.fabric_max        = 30;
        phase.link_max          = 40;
        phase.fabric_error_rate = 10;
        phase.link_error_rate   = 2;
        phase.bready_rate       = 800;
        phase.sync_rate         = 200;
        phase.timeout_rate      = 200;
        phase.down_rate         = 1;
        phase.up_rate           = 50;
      end
      // short timeouts against slow links
      1: begin
        phase.issue_rate      = 500;
        phase.persistent_rate = 900;
        phase.fabric_max      = 20;
        phase.link_min        = 1;
        phase.link_max        = 30;
        phase.bready_rate     = 900;
        phase.sync_rate       = 300;
        phase.off_rate        = 2;
        phase.timeout_rate    = 400;
        phase.hang_rate       = 5;
        phase.hang_max        = 100;
      end
      // hangs, link-downs and errors
      2: begin
        phase.issue_rate        = 400;
        phase.persistent_rate   = 700;
        phase.fabric_max        = 40;
        phase.link_max          = 60;
        phase.fabric_error_rate = 30;
        phase.link_error_rate   = 20;
        phase.hang_rate         = 3;
        phase.hang_max          = 300;
        phase.down_rate         = 3;
        phase.up_rate           = 30;
        phase.bready_rate       = 600;
        phase.off_rate          = 3;
        phase.sync_rate         = 100;
        phase.timeout_rate      = 100;
        phase.reset_rate        = 1;
      end
      // one hot id with slow fabric, so its ring fills
      3: begin
        phase.issue_rate      = 900;
        phase.persistent_rate = 500;
        phase.hot_rate        = 800;
        phase.fabric_min      = 100;
        phase.fabric_max      = 400;
        phase.link_max        = 30;
        phase.bready_rate     = 950;
        phase.sync_rate       = 100;
        phase.timeout_rate    = 50;
      end
      // back to back with the bridge always ready
      4: begin
        phase.issue_rate      = PER_MILLE;
        phase.persistent_rate = 900;
        phase.fabric_min      = 2;
        phase.fabric_max      = 8;
        phase.link_min        = 2;
        phase.link_max        = 8;
        phase.bready_rate     = PER_MILLE;
        phase.sync_rate       = 300;
        phase.timeout_rate    = 100;
      end
      default: begin
        phase.issue_rate        = $urandom_range(PER_MILLE);
        phase.persistent_rate   = $urandom_range(PER_MILLE);
        phase.hot_rate          = $urandom_range(500);
        phase.fabric_min        = $urandom_range(4, 2);
        phase.fabric_max        = $urandom_range(80, 4);
        phase.link_min          = $urandom_range(4, 1);
        phase.link_max          = $urandom_range(80, 4);
        phase.fabric_error_rate = $urandom_range(50);
        phase.link_error_rate   = $urandom_range(30);
        phase.hang_rate         = $urandom_range(5);
        phase.hang_max          = $urandom_range(400, 1);
        phase.down_rate         = $urandom_range(5);
        phase.up_rate           = $urandom_range(100, 5);
        phase.bready_rate       = $urandom_range(PER_MILLE, 300);
        phase.off_rate          = $urandom_range(10);
        phase.sync_rate         = $urandom_range(300);
        phase.timeout_rate      = $urandom_range(300);
        phase.reset_rate        = $urandom_range(1);
      end
    endcase
    return phase;
  endfunction

  function automatic bit settled();
    bit quiet = !mem_bvalid && !link_bvalid && !out_valid && !fabric_pending && !link_pending;
    for (int unsigned k = 0; k < IDS; k++) begin
      quiet = quiet && (order[k].size() == 0) && (outstanding[k] == 0) && (owed[k] == 0);
      quiet = quiet && (fabric_replies[k].size() == 0) && (link_replies[k].size() == 0);
    end
    return quiet;
  endfunction

  // every write answered, every link burst returned and the link up
  task automatic drain();
    int unsigned drain_cycles = 0;
    knobs = quiet_knobs();
    hang_until = 0;
    for (int unsigned k = 0; k < IDS; k++) fabric_hold[k] = 1'b0;
    while (!(settled() && mirror_link_up && link_up_reg) && (drain_cycles < DRAIN_LIMIT)) begin
      drive_cycle();
      drain_cycles++;
    end
    run_cycles(2);
    if (!settled()) report_error("writes or link bursts still open after the drain");
  endtask

  // drain, set MIRROR_TIMEOUT in OFF and enter SYNC
  task automatic start_sync(input int unsigned timeout);
    drain();
    force_off = 1'b1;
    run_cycles(COMMAND_GAP + 2);
    regs_join_timeout = MIRROR_TIMEOUT_W'(timeout);
    run_cycles(COMMAND_GAP + 1);
    knobs.sync_rate = PER_MILLE;
    run_cycles(COMMAND_GAP + 2);
    knobs.sync_rate = 0;
    if (state != STATE_SYNC) report_error("SYNC not entered for a directed case");
  endtask

  // issue writes of one id one by one, with the link controller hung
  task automatic issue_held(input int unsigned k, input int unsigned count);
    hang_until = cycle + 100_000;
    for (int unsigned n = 0; n < count; n++) begin
      force_issue = int'(k);
      drive_cycle();
    end
    run_cycles(1);
  endtask

  // A link B is matched in the break cycle of each cause, then RESUME and mirrored traffic show nothing left owed.
  task automatic break_cases();
    int unsigned expiry;

    // link-down break: the link falls in the cycle of the B handshake, so both meet in the next cycle
    start_sync(LONG_TIMEOUT);
    issue_held(0, 3);
    issue_held(1, 2);
    force_link = 0;
    force_down = 1'b1;
    run_cycles(1);
    hang_until = 0;
    knobs.up_rate = 0;
    run_cycles(40);
    knobs.up_rate = PER_MILLE;
    drain();

    // timeout break in the cycle that the oldest write's own B is matched
    start_sync(5 + $urandom_range(20));
    issue_held(0, 3);
    expiry = book[waiting[0][0]].issued + regs_join_timeout + 1;
    while (cycle + 2 < expiry) drive_cycle();
    force_link = 0;
    drive_cycle();
    hang_until = 0;
    drain();

    // timeout break of ID 0 in the cycle that a B of ID 1 is matched
    start_sync(8 + $urandom_range(20));
    issue_held(0, 2);
    issue_held(1, 2);
    expiry = book[waiting[0][0]].issued + regs_join_timeout + 1;
    while (cycle + 2 < expiry) drive_cycle();
    force_link = 1;
    drive_cycle();
    hang_until = 0;
    drain();

    // link error break with younger writes waiting, EN 0 in the same cycle
    start_sync(LONG_TIMEOUT);
    issue_held(2 % IDS, 3);
    force_link = 2 % IDS;
    force_link_resp = RESP_SLVERR;
    force_link_resp_valid = 1'b1;
    drive_cycle();
    force_off   = 1'b1;
    force_issue = 1;
    drive_cycle();
    hang_until = 0;
    drain();

    // stale expiry outside SYNC with the write's own B matched in its expiry cycle
    start_sync(10 + $urandom_range(20));
    issue_held(1, 3);
    force_off = 1'b1;
    run_cycles(1);
    expiry = book[waiting[1][0]].issued + regs_join_timeout + 1;
    while (cycle + 2 < expiry) drive_cycle();
    force_link = 1;
    drive_cycle();
    hang_until = 0;
    drain();

    // expiry at MIRROR_TIMEOUT 0 and 1, then RESUME and mirrored traffic
    for (int unsigned timeout = 0; timeout < 2; timeout++) begin
      start_sync(timeout);
      issue_held(0, 2);
      hang_until = 0;
      drain();
      knobs = phase_knobs(4);
      knobs.sync_rate = PER_MILLE;
      knobs.link_max = 2;
      run_cycles(200);
      drain();
    end

    // fabric and link B of one write in the same cycle, then two heads complete together
    start_sync(LONG_TIMEOUT);
    for (int unsigned k = 0; k < 2; k++) fabric_hold[k] = 1'b1;
    issue_held(0, 1);
    issue_held(1, 1);
    run_cycles(8);
    fabric_hold[0] = 1'b0;
    force_fabric = 0;
    force_link = 0;
    drive_cycle();
    fabric_hold[1] = 1'b0;
    hang_until = 0;
    force_fabric = 1;
    drive_cycle();
    drain();

    // a write left broken, with its fabric B held past the RESUME, is still answered SLVERR
    start_sync(LONG_TIMEOUT);
    issue_held(0, 1);
    force_down = 1'b1;
    run_cycles(2);
    fabric_hold[1] = 1'b1;
    force_issue = 1;
    run_cycles(2);
    hang_until = 0;
    for (int unsigned n = 0; (n < DRAIN_LIMIT) && !(join_regs_status.idle && join_regs_status.link_up); n++) begin
      drive_cycle();
    end
    knobs.sync_rate = PER_MILLE;
    run_cycles(COMMAND_GAP + 2);
    knobs.sync_rate = 0;
    if (state != STATE_SYNC) report_error("RESUME refused with the link up and nothing outstanding");
    fabric_hold[1] = 1'b0;
    drain();

    // an owed B is dropped, then RESUME and mirrored traffic complete OKAY
    start_sync(LONG_TIMEOUT);
    issue_held(0, 4);
    force_down = 1'b1;
    run_cycles(3);
    hang_until = 0;
    drain();
    knobs = phase_knobs(0);
    knobs.sync_rate = PER_MILLE;
    knobs.down_rate = 0;
    knobs.link_error_rate = 0;
    run_cycles(300);
    drain();
  endtask

  // one id fills its ring with the fabric held, then drains
  task automatic full_ring_case();
    int unsigned settle_cycles = 0;
    drain();
    knobs = quiet_knobs();
    fabric_hold[0] = 1'b1;
    force_persistent = 1'b0;
    while ((order[0].size() < SLOTS) && (settle_cycles < DRAIN_LIMIT)) begin
      force_issue = 0;
      drive_cycle();
      settle_cycles++;
    end
    run_cycles(4);
    if (join_haz_ring_ready[0]) report_error("ring ready with every slot taken");
    force_persistent = 1'b1;
    fabric_hold[0]   = 1'b0;
    drain();
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d, %0d IDs, %0d slots, %0d entries", seed, IDS, SLOTS, ENTRIES);

    knobs = quiet_knobs();
    reset_left = 3;
    run_cycles(4);

    force_persistent = 1'b0;
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      knobs = phase_knobs(phase % PROFILES);
      run_cycles(PHASE_CYCLES);
    end
    force_persistent = 1'b1;

    break_cases();
    full_ring_case();
    drain();

    // reset in mid-traffic, then traffic from the first cycle after it
    knobs = phase_knobs(0);
    run_cycles(300);
    reset_left = 2;
    run_cycles(3);
    run_cycles(500);
    drain();
    run_cycles(2);

    $display("%0d issued (%0d plain, %0d mirrored, %0d broken), %0d answered, %0d resets", issues, kind_count[0],
             kind_count[1], kind_count[2], answered, resets);
    $display("breaks: %0d link error, %0d timeout, %0d link down; %0d stale timeouts", cause_link_err, cause_timeout,
             cause_link_down, stale_timeouts);
    $display("link B matched in a link-down break %0d, in a timeout break %0d, in its own expiry %0d (stale %0d)",
             link_in_down_break, link_in_timeout_break, link_in_own_expiry, link_in_own_stale_expiry);
    $display("EN 0 in a break %0d, issue in a break %0d, fabric and link B of one write %0d, owed drops %0d",
             off_in_break, issue_in_break, same_write_fill, owed_drops);
    $display("two heads %0d, expiry at timeout 0 %0d and 1 %0d, ring-full cycles %0d", two_heads, expiry_timeout0,
             expiry_timeout1, ring_full);
    $display("okay mirrored %0d, slverr broken %0d, failed %0d, link error %0d, fabric error mirrored %0d",
             okay_mirrored, slverr_broken, slverr_failed, slverr_link, fabric_error_mirrored);
    $display("broken writes answered in SYNC %0d, writes issued in the first cycle after reset %0d", broken_in_sync,
             first_cycle_issues);
    if ((errors == 0) && (answered + discarded == issues) && (kind_count[0] != 0) && (kind_count[1] != 0) && (kind_count[2] != 0)
        && (cause_link_err != 0) && (cause_timeout != 0) && (cause_link_down != 0) && (stale_timeouts != 0)
        && (link_in_down_break != 0) && (link_in_timeout_break != 0) && (link_in_own_expiry != 0)
        && (link_in_own_stale_expiry != 0) && (off_in_break != 0) && (issue_in_break != 0) && (same_write_fill != 0)
        && (owed_drops != 0) && (two_heads != 0) && (expiry_timeout0 != 0) && (expiry_timeout1 != 0)
        && (ring_full != 0) && (okay_mirrored != 0) && (slverr_broken != 0) && (slverr_failed != 0)
        && (slverr_link != 0) && (fabric_error_mirrored != 0) && (broken_in_sync != 0) && (first_cycle_issues >= 2)
        && (resets >= 2)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
