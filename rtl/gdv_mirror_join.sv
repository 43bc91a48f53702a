module gdv_mirror_join
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // writes leaving the overlap check
    input  logic                               haz_issue_valid,
    input  mirror_issue_t                      haz_issue,
    output logic                               join_haz_sync,
    output logic                               join_haz_broken,
    output logic          [    MIRROR_IDS-1:0] join_haz_ring_ready,
    output logic                               join_haz_free_valid,
    output logic          [MIRROR_ENTRY_W-1:0] join_haz_free_entry,

    // fabric b
    input  logic                  mem_bvalid,
    output logic                  mem_bready,
    input  logic [  MEM_ID_W-1:0] mem_bid,
    input  logic [AXI_RESP_W-1:0] mem_bresp,

    // link b
    input  logic                  link_bvalid,
    output logic                  link_bready,
    input  logic [ LINK_ID_W-1:0] link_bid,
    input  logic [AXI_RESP_W-1:0] link_bresp,

    // b to the bridge
    output logic                  bmem_bvalid,
    input  logic                  bmem_bready,
    output logic [  MEM_ID_W-1:0] bmem_bid,
    output logic [AXI_RESP_W-1:0] bmem_bresp,

    input logic mirror_link_up,

    // register file
    input  mirror_cmd_t                           regs_join_cmd,
    input  logic           [MIRROR_TIMEOUT_W-1:0] regs_join_timeout,
    output mirror_status_t                        join_regs_status,
    output mirror_event_t                         join_regs_event
);

  localparam int unsigned IDS = MIRROR_IDS;
  localparam int unsigned ID_W = MIRROR_ID_W;
  localparam int unsigned ENTRY_W = MIRROR_ENTRY_W;
  localparam int unsigned ID_COUNT_W = MIRROR_ID_COUNT_W;
  localparam int unsigned COUNT_W = MIRROR_COUNT_W;
  localparam int unsigned TIME_W = MIRROR_TIMEOUT_W;

  // b to the bridge, one output register
  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic [AXI_RESP_W-1:0] resp;
    logic                  missed;
    logic                  persistent;
    logic [ENTRY_W-1:0]    entry;
  } bridge_b_t;

  logic                                           ready_q;
  mirror_state_e                                  state_q;
  mirror_state_e                                  state_d;
  logic                                           link_up_q;
  logic          [    TIME_W-1:0]                 now_q;
  logic          [    TIME_W-1:0]                 due_q;

  // registered b of both sides
  logic                                           fabric_valid_q;
  logic          [      ID_W-1:0]                 fabric_id_q;
  logic          [AXI_RESP_W-1:0]                 fabric_resp_q;
  logic                                           link_accept;
  logic          [      ID_W-1:0]                 link_id;
  logic                                           link_valid_q;
  logic          [      ID_W-1:0]                 link_id_q;
  logic          [AXI_RESP_W-1:0]                 link_resp_q;

  // rings
  logic          [       IDS-1:0]                 ring_issue;
  logic          [       IDS-1:0]                 ring_fabric;
  logic          [       IDS-1:0]                 ring_accept;
  logic          [       IDS-1:0]                 ring_link;
  logic          [       IDS-1:0]                 ring_expected;
  logic          [       IDS-1:0]                 ring_link_error;
  logic          [       IDS-1:0]                 ring_expire;
  logic          [       IDS-1:0]                 head_done;
  logic          [       IDS-1:0][AXI_RESP_W-1:0] head_resp;
  logic          [       IDS-1:0]                 head_missed;
  logic          [       IDS-1:0]                 head_persistent;
  logic          [       IDS-1:0][   ENTRY_W-1:0] head_entry;
  logic          [       IDS-1:0]                 head_pop;
  logic          [       IDS-1:0][ID_COUNT_W-1:0] owed_next;
  // the per-id counts are read by the checker only, and the status keeps the totals
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [       IDS-1:0][ID_COUNT_W-1:0] owed;
  logic          [       IDS-1:0][ID_COUNT_W-1:0] outstanding;
  /* verilator lint_on UNUSEDSIGNAL */

  // state and break
  mirror_cause_t                                  cause;
  logic                                           break_now;
  logic                                           stale_timeout;

  // output register and round robin
  logic          [       IDS-1:0]                 grant;
  logic                                           load;
  bridge_b_t                                      out_d;
  logic                                           out_valid_q;
  bridge_b_t                                      out_q;
  logic                                           out_take;

  // status
  logic                                           issue_mirrored;
  logic          [   COUNT_W-1:0]                 outstanding_q;
  logic          [   COUNT_W-1:0]                 owed_q;
  logic          [   COUNT_W-1:0]                 owed_sum;
  logic                                           idle_q;

  // ready outputs and the registered link state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q   <= 1'b0;
      link_up_q <= 1'b0;
    end else begin
      ready_q   <= 1'b1;
      link_up_q <= mirror_link_up;
    end
  end

  assign mem_bready  = ready_q;
  assign link_bready = ready_q;

  // The due cycle of a write issued in cycle e is e + MIRROR_TIMEOUT, formed a cycle ahead. MIRROR_TIMEOUT is only
  // written in OFF, and the APB write that enters SYNC completes two cycles later at the earliest, so no mirrored
  // write takes a due from the old value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      due_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      due_q <= now_q + regs_join_timeout + 1'b1;
    end
  end

  // fabric b and link b registers
  assign link_id = link_bid[ID_W-1:0];
  assign link_accept = link_bvalid && ready_q && ring_expected[link_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_valid_q <= 1'b0;
      link_valid_q   <= 1'b0;
    end else begin
      fabric_valid_q <= mem_bvalid && ready_q;
      link_valid_q   <= link_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_bvalid && ready_q) begin
      fabric_id_q   <= mem_bid[ID_W-1:0];
      fabric_resp_q <= mem_bresp;
    end
    if (link_accept) begin
      link_id_q   <= link_id;
      link_resp_q <= link_bresp;
    end
  end

  // one ring per id
  for (genvar k = 0; k < IDS; k++) begin : g_ring
    assign ring_issue[k]  = haz_issue_valid && (haz_issue.aw.id[ID_W-1:0] == ID_W'(k));
    assign ring_fabric[k] = fabric_valid_q && (fabric_id_q == ID_W'(k));
    assign ring_accept[k] = link_accept && (link_id == ID_W'(k));
    assign ring_link[k]   = link_valid_q && (link_id_q == ID_W'(k));

    gdv_mirror_ring u_ring (
        .clk             (clk),
        .rst_n           (rst_n),
        .issue_valid     (ring_issue[k]),
        .issue_kind      (haz_issue.kind),
        .issue_persistent(haz_issue.aw.persistent),
        .issue_entry     (haz_issue.entry),
        .issue_due       (due_q),
        .now             (now_q),
        .ready           (join_haz_ring_ready[k]),
        .fabric_valid    (ring_fabric[k]),
        .fabric_resp     (fabric_resp_q),
        .link_accept     (ring_accept[k]),
        .link_valid      (ring_link[k]),
        .link_resp       (link_resp_q),
        .link_expected   (ring_expected[k]),
        .link_error      (ring_link_error[k]),
        .expire          (ring_expire[k]),
        .fail_all        (break_now),
        .head_done       (head_done[k]),
        .head_resp       (head_resp[k]),
        .head_missed     (head_missed[k]),
        .head_persistent (head_persistent[k]),
        .head_entry      (head_entry[k]),
        .head_pop        (head_pop[k]),
        .owed            (owed[k]),
        .owed_next       (owed_next[k]),
        .outstanding     (outstanding[k])
    );
  end

  // break, from flops and the registered link b only
  assign cause = '{
          link_err: (state_q == MIRROR_SYNC) && (ring_link_error != '0),
          timeout: (state_q == MIRROR_SYNC) && (ring_expire != '0),
          link_down: (state_q == MIRROR_SYNC) && !link_up_q
      };
  assign break_now = cause.link_err || cause.timeout || cause.link_down;
  assign stale_timeout = (state_q != MIRROR_SYNC) && (ring_expire != '0);

  assign join_haz_sync = (state_q == MIRROR_SYNC) && !break_now;
  assign join_haz_broken = (state_q == MIRROR_BROKEN) || break_now;

  always_comb begin
    state_d = state_q;
    if (regs_join_cmd.enter_off) begin
      state_d = MIRROR_OFF;
    end else if (regs_join_cmd.enter_sync) begin
      state_d = MIRROR_SYNC;
    end else if (break_now) begin
      state_d = MIRROR_BROKEN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MIRROR_OFF;
    end else begin
      state_q <= state_d;
    end
  end

  // complete ring heads share the bridge b channel round robin
  assign load = (head_done != '0) && (!out_valid_q || bmem_bready);
  assign head_pop = load ? grant : '0;

  gdv_rr_arb #(
      .N(IDS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (head_done),
      .advance(load),
      .grant  (grant)
  );

  always_comb begin
    out_d = '0;
    for (int unsigned k = 0; k < IDS; k++) begin
      if (grant[k]) begin
        out_d = '{
            id: ID_W'(k),
            resp: head_resp[k],
            missed: head_missed[k],
            persistent: head_persistent[k],
            entry: head_entry[k]
        };
      end
    end
  end

  assign out_take = out_valid_q && bmem_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load || out_take) begin
      out_valid_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_q <= out_d;
    end
  end

  assign bmem_bvalid = out_valid_q;
  assign bmem_bid = MEM_ID_W'(out_q.id);
  assign bmem_bresp = out_q.resp;
  assign join_haz_free_valid = out_take && out_q.persistent;
  assign join_haz_free_entry = out_q.entry;

  // status, all from flops
  assign issue_mirrored = haz_issue_valid && (haz_issue.kind == KIND_MIRRORED);

  always_comb begin
    owed_sum = '0;
    for (int unsigned k = 0; k < IDS; k++) begin
      owed_sum = owed_sum + COUNT_W'(owed_next[k]);
    end
  end

  // the issue is late, so both outcomes of the outstanding count are formed first
  logic [COUNT_W-1:0] outstanding_idle;
  logic [COUNT_W-1:0] outstanding_issue;
  logic               idle_idle;
  logic               idle_issue;

  assign outstanding_idle  = link_accept ? outstanding_q - 1'b1 : outstanding_q;
  assign outstanding_issue = link_accept ? outstanding_q : outstanding_q + 1'b1;
  assign idle_idle         = link_accept ? (outstanding_q == COUNT_W'(1)) : (outstanding_q == '0);
  assign idle_issue        = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      owed_q        <= '0;
      idle_q        <= 1'b1;
    end else begin
      outstanding_q <= issue_mirrored ? outstanding_issue : outstanding_idle;
      owed_q        <= owed_sum;
      idle_q        <= issue_mirrored ? idle_issue : idle_idle;
    end
  end

  assign join_regs_status = '{
          state: state_q,
          link_up: link_up_q,
          outstanding: outstanding_q,
          owed: owed_q,
          idle: idle_q
      };

  assign join_regs_event = '{cause: cause, stale_timeout: stale_timeout, missed: out_take && out_q.missed};

  // only bits of the id below the ring count select a ring; the bridge's awid is its host number
  logic unused_ids;
  assign unused_ids = ^{mem_bid, link_bid};

endmodule
