module gdv_mirror_ring_chk
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
#(
    localparam int unsigned SLOTS = MIRROR_RING_SLOTS,
    localparam int unsigned SLOT_W = MIRROR_SLOT_W,
    localparam int unsigned COUNT_W = MIRROR_ID_COUNT_W,
    localparam int unsigned DUE_W = MIRROR_TIMEOUT_W,
    // kind, persistent, entry, fabric in, fabric response, link done, link okay
    localparam int unsigned SLOT_BITS = 2 + 1 + MIRROR_ENTRY_W + 1 + AXI_RESP_W + 1 + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                issue_valid,
    input mirror_kind_e                        issue_kind,
    input logic         [MIRROR_TIMEOUT_W-1:0] issue_due,
    input logic         [MIRROR_TIMEOUT_W-1:0] now,
    input logic                                ready,
    input logic                                fabric_valid,
    input logic                                link_accept,
    input logic                                link_valid,
    input logic                                fail_all,
    input logic                                head_pop,
    input logic                                head_done,

    // inside the ring
    input logic [    SLOTS-1:0][SLOT_BITS-1:0] slot_q,
    input logic [SLOT_BITS-1:0]                head_q,
    input logic [   SLOT_W-1:0]                wr_q,
    input logic [   SLOT_W-1:0]                rd_q,
    input logic [   SLOT_W-1:0]                rd_next_q,
    input logic [   SLOT_W-1:0]                fabric_q,
    input logic [  COUNT_W-1:0]                count_q,
    input logic [    SLOTS-1:0][   SLOT_W-1:0] queue_slot_q,
    input logic [    SLOTS-1:0][    DUE_W-1:0] queue_due_q,
    input logic [   SLOT_W-1:0]                queue_wr_q,
    input logic [   SLOT_W-1:0]                queue_next_q,
    input logic [  COUNT_W-1:0]                queue_count_q,
    input logic [   SLOT_W-1:0]                queue_head_slot_q,
    input logic [    DUE_W-1:0]                queue_head_due_q,
    input logic                                expire_q,
    input logic                                push,
    input logic                                match,
    input logic                                drop,
    input logic                                fail,
    input logic [  COUNT_W-1:0]                owed_q,
    input logic [  COUNT_W-1:0]                outstanding_q
);

  localparam int unsigned LINK_OKAY_BIT = 0;
  localparam int unsigned LINK_DONE_BIT = 1;
  localparam int unsigned FABRIC_IN_BIT = 1 + 1 + AXI_RESP_W;
  localparam int unsigned KIND_LSB = SLOT_BITS - 2;

  // The first edge is skipped too, because a simulation can start in reset with the synchronized reset still at
  // its random start value.
  logic first_edge_done = 1'b0;

  always @(posedge clk) begin
    first_edge_done <= 1'b1;
  end

  function automatic logic [SLOT_W-1:0] place(input int unsigned index);
    return SLOT_W'(index % SLOTS);
  endfunction

  function automatic logic waits_for_link(input logic [SLOT_BITS-1:0] slot);
    return (mirror_kind_e'(slot[KIND_LSB+:2]) == KIND_MIRRORED) && !slot[LINK_DONE_BIT];
  endfunction

  // a response counts only once its b is in
  function automatic logic same_slot(input logic [SLOT_BITS-1:0] a, input logic [SLOT_BITS-1:0] b);
    logic [SLOT_BITS-1:0] mask;
    mask = '1;
    mask[FABRIC_IN_BIT-1-:AXI_RESP_W] = {AXI_RESP_W{a[FABRIC_IN_BIT]}};
    mask[LINK_OKAY_BIT] = a[LINK_DONE_BIT];
    return ((a ^ b) & mask) == '0;
  endfunction

  logic               reset;
  logic [ SLOT_W-1:0] queue_head;
  logic               queue_in_order;
  logic [COUNT_W-1:0] waiting_slots;
  logic               done_expected;

  assign reset = !rst_n || !first_edge_done;
  assign queue_head = place(queue_next_q + SLOTS - 1);

  // the link queue holds exactly the ring's mirrored slots still waiting for their link b, oldest first
  always_comb begin
    queue_in_order = 1'b1;
    waiting_slots  = '0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      logic [SLOT_W-1:0] entry;
      logic [SLOT_W-1:0] slot;
      entry = place(queue_head + i);
      slot  = queue_slot_q[entry];
      if (i < queue_count_q) begin
        queue_in_order = queue_in_order && waits_for_link(slot_q[slot]) && (place(slot + SLOTS - rd_q) < count_q);
        if ((i != 0) && (place(slot + SLOTS - rd_q) <= place(queue_slot_q[place(entry+SLOTS-1)] + SLOTS - rd_q))) begin
          queue_in_order = 1'b0;
        end
      end
      if ((i < count_q) && waits_for_link(slot_q[place(rd_q+i)])) begin
        waiting_slots = waiting_slots + 1'b1;
      end
    end
    done_expected = (count_q != '0) && head_q[FABRIC_IN_BIT]
                    && ((mirror_kind_e'(head_q[KIND_LSB+:2]) != KIND_MIRRORED) || head_q[LINK_DONE_BIT]);
  end

  // ring pointers, room and the head register
  assert property (@(posedge clk) disable iff (reset) count_q <= COUNT_W'(SLOTS));
  assert property (@(posedge clk) disable iff (reset) ready == (count_q < COUNT_W'(SLOTS)));
  assert property (@(posedge clk) disable iff (reset) issue_valid |-> ready);
  assert property (@(posedge clk) disable iff (reset) wr_q == place(rd_q + count_q));
  assert property (@(posedge clk) disable iff (reset) rd_next_q == place(rd_q + 1));
  assert property (@(posedge clk) disable iff (reset) count_q != '0 |-> same_slot(head_q, slot_q[rd_q]));
  assert property (@(posedge clk) disable iff (reset) head_done == done_expected);
  assert property (@(posedge clk) disable iff (reset) head_pop |-> head_done);

  // fills land on a slot still waiting for them
  assert property (@(posedge clk) disable iff (reset) fabric_valid |-> !slot_q[fabric_q][FABRIC_IN_BIT]);
  assert property (@(posedge clk) disable iff (reset) fabric_valid |-> place(fabric_q + SLOTS - rd_q) < count_q);
  assert property (@(posedge clk) disable iff (reset) match |-> waits_for_link(slot_q[queue_head_slot_q]));

  // link queue
  assert property (@(posedge clk) disable iff (reset) queue_count_q <= count_q);
  assert property (@(posedge clk) disable iff (reset) queue_next_q == place(queue_wr_q + SLOTS - queue_count_q + 1));
  assert property (@(posedge clk) disable iff (reset)
      queue_count_q != '0 |-> (queue_head_slot_q == queue_slot_q[queue_head]) && (queue_head_due_q == queue_due_q[queue_head]));
  assert property (@(posedge clk) disable iff (reset) queue_in_order);
  assert property (@(posedge clk) disable iff (reset) waiting_slots == queue_count_q);
  assert property (@(posedge clk) disable iff (reset) push |-> (issue_kind == KIND_MIRRORED) && !fail);

  // the expiry flop names the head whose due cycle was the previous one
  assert property (@(posedge clk) disable iff (reset) expire_q |-> queue_count_q != '0);
  assert property (@(posedge clk) disable iff (reset)
      queue_count_q != '0 |-> expire_q == (queue_head_due_q == DUE_W'(now - 1'b1)));
  assert property (@(posedge clk) disable iff (reset) fail_all |-> fail);

  // owed link b: only with nothing waiting, and never above the bursts outstanding
  assert property (@(posedge clk) disable iff (reset) owed_q != '0 |-> queue_count_q == '0);
  assert property (@(posedge clk) disable iff (reset) owed_q + queue_count_q <= outstanding_q + COUNT_W'(link_valid));
  assert property (@(posedge clk) disable iff (reset) link_valid |-> match || drop);
  assert property (@(posedge clk) disable iff (reset) link_accept |-> outstanding_q != '0);

endmodule

bind gdv_mirror_ring gdv_mirror_ring_chk u_chk (.*);
