module gdv_mirror_ring
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // writes of this id leaving the overlap check
    input  logic                                issue_valid,
    input  mirror_kind_e                        issue_kind,
    input  logic                                issue_persistent,
    input  logic         [  MIRROR_ENTRY_W-1:0] issue_entry,
    input  logic         [MIRROR_TIMEOUT_W-1:0] issue_due,
    input  logic         [MIRROR_TIMEOUT_W-1:0] now,
    output logic                                ready,

    // fabric b, one cycle after its handshake
    input logic                  fabric_valid,
    input logic [AXI_RESP_W-1:0] fabric_resp,

    // link b: counted at its handshake, matched one cycle later
    input  logic                  link_accept,
    input  logic                  link_valid,
    input  logic [AXI_RESP_W-1:0] link_resp,
    output logic                  link_expected,
    output logic                  link_error,

    // timeout and break
    output logic expire,
    input  logic fail_all,

    // oldest slot
    output logic                      head_done,
    output logic [    AXI_RESP_W-1:0] head_resp,
    output logic                      head_missed,
    output logic                      head_persistent,
    output logic [MIRROR_ENTRY_W-1:0] head_entry,
    input  logic                      head_pop,

    output logic [MIRROR_ID_COUNT_W-1:0] owed,
    output logic [MIRROR_ID_COUNT_W-1:0] owed_next,
    output logic [MIRROR_ID_COUNT_W-1:0] outstanding
);

  localparam int unsigned SLOTS = MIRROR_RING_SLOTS;
  localparam int unsigned SLOT_W = MIRROR_SLOT_W;
  localparam int unsigned COUNT_W = MIRROR_ID_COUNT_W;
  localparam int unsigned ENTRY_W = MIRROR_ENTRY_W;
  localparam int unsigned DUE_W = MIRROR_TIMEOUT_W;

  typedef struct packed {
    mirror_kind_e          kind;
    logic                  persistent;
    logic [ENTRY_W-1:0]    entry;
    logic                  fabric_in;
    logic [AXI_RESP_W-1:0] fabric_resp;
    logic                  link_done;
    logic                  link_okay;
  } slot_t;

  function automatic logic [SLOT_W-1:0] slot_next(input logic [SLOT_W-1:0] index);
    return (index == SLOT_W'(SLOTS - 1)) ? '0 : index + 1'b1;
  endfunction

  // slots
  slot_t [  SLOTS-1:0]             slot_q;
  logic  [ SLOT_W-1:0]             wr_q;
  logic  [ SLOT_W-1:0]             rd_q;
  logic  [ SLOT_W-1:0]             rd_next_q;
  logic  [ SLOT_W-1:0]             fabric_q;
  logic  [COUNT_W-1:0]             count_q;
  logic                            ready_q;
  slot_t                           head_q;
  slot_t                           head_base;
  slot_t                           head_d;
  logic  [ SLOT_W-1:0]             head_index;
  logic                            head_issue;
  logic                            head_fabric;
  logic                            head_link;
  logic                            head_fail;
  logic                            head_load;

  // link queue of mirrored slots waiting for their link b, in issue order
  logic  [  SLOTS-1:0][SLOT_W-1:0] queue_slot_q;
  logic  [  SLOTS-1:0][ DUE_W-1:0] queue_due_q;
  logic  [ SLOT_W-1:0]             queue_wr_q;
  logic  [ SLOT_W-1:0]             queue_next_q;
  logic  [COUNT_W-1:0]             queue_count_q;
  logic  [ SLOT_W-1:0]             queue_head_slot_q;
  logic  [  DUE_W-1:0]             queue_head_due_q;
  logic                            expire_q;
  logic                            push;
  logic                            push_head;
  logic                            match;
  logic                            drop;
  logic                            fail;
  logic                            queue_left;
  logic                            due_hit;

  logic  [COUNT_W-1:0]             owed_q;
  logic  [COUNT_W-1:0]             outstanding_q;

  // link b matching: an owed b is dropped, any other fills the oldest waiting mirrored slot
  assign push = issue_valid && (issue_kind == KIND_MIRRORED);
  assign match = link_valid && (owed_q == '0) && (queue_count_q != '0);
  assign drop = link_valid && (owed_q != '0);
  assign link_error = match && (link_resp != RESP_OKAY);
  assign link_expected = (outstanding_q != '0);

  // An expiry or a break fails every slot still waiting after this cycle's match.
  assign expire = expire_q;
  assign fail = fail_all || expire_q;

  // slot state
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic issue_set;
    logic fabric_set;
    logic link_set;
    logic fail_set;

    assign issue_set  = issue_valid && (wr_q == SLOT_W'(s));
    assign fabric_set = fabric_valid && (fabric_q == SLOT_W'(s));
    assign link_set   = match && (queue_head_slot_q == SLOT_W'(s));
    assign fail_set   = fail && (slot_q[s].kind == KIND_MIRRORED) && !slot_q[s].link_done;

    always_ff @(posedge clk) begin
      if (issue_set) begin
        slot_q[s].kind       <= issue_kind;
        slot_q[s].persistent <= issue_persistent;
        slot_q[s].entry      <= issue_entry;
      end
      if (issue_set || fabric_set) begin
        slot_q[s].fabric_in <= !issue_set;
      end
      if (fabric_set) begin
        slot_q[s].fabric_resp <= fabric_resp;
      end
      if (issue_set || link_set || fail_set) begin
        slot_q[s].link_done <= !issue_set;
      end
      if (link_set || fail_set) begin
        slot_q[s].link_okay <= link_set && (link_resp == RESP_OKAY);
      end
    end
  end

  // ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q      <= '0;
      rd_q      <= '0;
      rd_next_q <= slot_next('0);
      fabric_q  <= '0;
      count_q   <= '0;
    end else begin
      if (issue_valid) begin
        wr_q <= slot_next(wr_q);
      end
      if (head_pop) begin
        rd_q      <= rd_next_q;
        rd_next_q <= slot_next(rd_next_q);
      end
      if (fabric_valid) begin
        fabric_q <= slot_next(fabric_q);
      end
      if (issue_valid != head_pop) begin
        count_q <= issue_valid ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // The issue comes late in the cycle, so both outcomes of the ready are formed first and the issue picks one.
  logic ready_idle;
  logic ready_issue;

  assign ready_idle  = head_pop || (count_q < COUNT_W'(SLOTS));
  assign ready_issue = head_pop ? (count_q < COUNT_W'(SLOTS)) : (count_q < COUNT_W'(SLOTS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= issue_valid ? ready_issue : ready_idle;
    end
  end

  assign ready = ready_q;

  // The head slot is kept in a register of its own, loaded from the slot behind it on a pop with this cycle's
  // fills applied, so the completion check and the round robin start from flops.
  assign head_index = head_pop ? rd_next_q : rd_q;
  assign head_base = head_pop ? slot_q[rd_next_q] : head_q;
  assign head_issue = issue_valid && (count_q == (head_pop ? COUNT_W'(1) : COUNT_W'(0)));
  assign head_fabric = fabric_valid && (fabric_q == head_index);
  assign head_link = match && (queue_head_slot_q == head_index);
  assign head_fail = fail && (head_base.kind == KIND_MIRRORED) && !head_base.link_done;

  always_comb begin
    head_d = head_base;
    if (head_fabric) begin
      head_d.fabric_in   = 1'b1;
      head_d.fabric_resp = fabric_resp;
    end
    if (head_link) begin
      head_d.link_done = 1'b1;
      head_d.link_okay = (link_resp == RESP_OKAY);
    end else if (head_fail) begin
      head_d.link_done = 1'b1;
      head_d.link_okay = 1'b0;
    end
    if (head_issue) begin
      head_d = '{
          kind: issue_kind,
          persistent: issue_persistent,
          entry: issue_entry,
          fabric_in: 1'b0,
          fabric_resp: RESP_OKAY,
          link_done: 1'b0,
          link_okay: 1'b0
      };
    end
  end

  assign head_load = head_pop || head_issue || head_fabric || head_link || head_fail;

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= head_d;
    end
  end

  // completion and response of the head
  always_comb begin
    head_done = (count_q != '0) && head_q.fabric_in && ((head_q.kind != KIND_MIRRORED) || head_q.link_done);
    head_missed = (head_q.kind == KIND_BROKEN)
                  || ((head_q.kind == KIND_MIRRORED) && (!head_q.link_okay || (head_q.fabric_resp != RESP_OKAY)));
    if (head_q.fabric_resp[1] || (head_q.kind == KIND_PLAIN)) begin
      head_resp = head_q.fabric_resp;
    end else if ((head_q.kind == KIND_MIRRORED) && head_q.link_okay && (head_q.fabric_resp == RESP_OKAY)) begin
      head_resp = RESP_OKAY;
    end else begin
      head_resp = RESP_SLVERR;
    end
  end

  assign head_persistent = head_q.persistent;
  assign head_entry = head_q.entry;

  // link queue
  always_ff @(posedge clk) begin
    if (push) begin
      queue_slot_q[queue_wr_q] <= wr_q;
      queue_due_q[queue_wr_q]  <= issue_due;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q    <= '0;
      queue_next_q  <= slot_next('0);
      queue_count_q <= '0;
    end else begin
      if (push) begin
        queue_wr_q <= slot_next(queue_wr_q);
      end
      if (fail) begin
        queue_next_q  <= slot_next(queue_wr_q);
        queue_count_q <= '0;
      end else begin
        if (match) begin
          queue_next_q <= slot_next(queue_next_q);
        end
        if (push != match) begin
          queue_count_q <= push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
        end
      end
    end
  end

  // head of the link queue, in flops like the ring head
  assign push_head = push && (queue_count_q == (match ? COUNT_W'(1) : COUNT_W'(0)));

  always_ff @(posedge clk) begin
    if (push_head) begin
      queue_head_slot_q <= wr_q;
      queue_head_due_q  <= issue_due;
    end else if (match) begin
      queue_head_slot_q <= queue_slot_q[queue_next_q];
      queue_head_due_q  <= queue_due_q[queue_next_q];
    end
  end

  // The due cycle is e + MIRROR_TIMEOUT for a write issued in cycle e. The head of the next cycle is compared
  // with it now, so the expiry in cycle e + MIRROR_TIMEOUT + 1 comes from a flop. Dues rise along the queue and
  // the timeout changes only with nothing outstanding, so the head is always in place by its own due cycle.
  assign queue_left = !fail && (push || (queue_count_q > (match ? COUNT_W'(1) : COUNT_W'(0))));

  always_comb begin
    if (push_head) begin
      due_hit = (issue_due == now);
    end else if (match) begin
      due_hit = (queue_due_q[queue_next_q] == now);
    end else begin
      due_hit = (queue_head_due_q == now);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expire_q <= 1'b0;
    end else begin
      expire_q <= queue_left && due_hit;
    end
  end

  // owed link b and link bursts outstanding
  always_comb begin
    owed_next = owed_q - COUNT_W'(drop);
    if (fail) begin
      owed_next = owed_q + queue_count_q - COUNT_W'(link_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q        <= '0;
      outstanding_q <= '0;
    end else begin
      if (fail || drop) begin
        owed_q <= owed_next;
      end
      if (push != link_accept) begin
        outstanding_q <= push ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
      end
    end
  end

  assign owed = owed_q;
  assign outstanding = outstanding_q;

endmodule
