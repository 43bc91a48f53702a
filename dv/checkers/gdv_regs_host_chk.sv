module gdv_regs_host_chk
  import gdv_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      host_link_up,
    input logic                      link_fall,
    input logic                      queue_push,
    input logic                      queue_pop,
    input logic                      queue_full,
    input logic                      queue_empty,
    /* verilator lint_off UNUSEDSIGNAL */  // only the barrier and stale fields are checked
    input reg_op_t                   queue_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [   WR_SEQ_W-1:0] tracker_regs_retire_seq,
    input logic                      host_peer_db_set_valid,
    input logic                      host_spad_wr_valid,
    input logic                      regs_route_rsp_valid,
    input logic                      outbound_regs_pba_set_valid,
    input logic    [   VECTOR_W-1:0] outbound_regs_pba_set_vector,
    input logic    [NUM_VECTORS-1:0] pba_q,
    input logic    [ REG_DATA_W-1:0] db_q,
    input logic    [ REG_DATA_W-1:0] peer_host_db_set,
    /* verilator lint_off UNUSEDSIGNAL */  // only the barrier of a pushed op is read
    input reg_op_t                   tracker_regs_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      head_peer_visible,
    input logic                      head_barrier_met,
    input logic                      write_db_clr,
    input logic    [ REG_DATA_W-1:0] head_wdata,
    input logic                      msg_valid_q,
    input logic    [   VECTOR_W-1:0] msg_vector_q,
    input logic                      outbound_regs_msg_ready
);

  // register queue never overflows or underflows
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full || queue_pop);
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty);
  assert property (@(posedge clk) disable iff (!rst_n) !queue_empty |-> !queue_head.stale);

  // peer-visible writes wait for their barrier
  assert property (@(posedge clk) disable iff (!rst_n)
      host_peer_db_set_valid || host_spad_wr_valid
      |-> seq_reached(
      tracker_regs_retire_seq, queue_head.barrier
  ));

  // nothing executes while the link is down
  assert property (@(posedge clk) disable iff (!rst_n)
      !host_link_up |-> !queue_pop && !host_peer_db_set_valid && !host_spad_wr_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !host_link_up |=> !regs_route_rsp_valid);

  // a pending bit set by outbound is kept
  assert property (@(posedge clk) disable iff (!rst_n)
      outbound_regs_pba_set_valid && !link_fall |=> pba_q[$past(
      outbound_regs_pba_set_vector
  )]);

  // doorbell set wins over a clear in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n) !link_fall |=> ((db_q & $past(
      peer_host_db_set
  )) == $past(
      peer_host_db_set
  )));

  logic [REG_DATA_W-1:0] db_set_and_clear;

  assign db_set_and_clear = write_db_clr ? (head_wdata & peer_host_db_set) : '0;

  assert property (@(posedge clk) disable iff (!rst_n)
      (db_set_and_clear != '0) && !link_fall |=> (db_q & $past(db_set_and_clear)) == $past(db_set_and_clear));

  db_set_clear_same_bit: cover property (@(posedge clk) disable iff (!rst_n) db_set_and_clear != '0);

  // barrier distance, on a retire count that does not wrap
  localparam int unsigned HALF_RANGE = 2 ** (WR_SEQ_W - 1);
  localparam int unsigned PTR_W = $clog2(REG_QUEUE_DEPTH);

  logic [31:0] retired_base_q;
  logic [WR_SEQ_W-1:0] retire_seq_last_q;
  logic [31:0] retired;
  logic [WR_SEQ_W-1:0] push_ahead;
  logic [31:0] push_barrier;
  logic [REG_QUEUE_DEPTH-1:0][31:0] barrier_q;
  logic [PTR_W-1:0] shadow_wr_q;
  logic [PTR_W-1:0] shadow_rd_q;
  logic [PTR_W:0] shadow_count_q;
  logic signed [32:0] head_lag;

  assign retired = retired_base_q + 32'(WR_SEQ_W'(tracker_regs_retire_seq - retire_seq_last_q));

  // a barrier is at most the host's cap ahead of the retire sequence when the op is pushed
  assign push_ahead = tracker_regs_op.barrier - tracker_regs_retire_seq;
  assign push_barrier = retired + {{(32 - WR_SEQ_W) {push_ahead[WR_SEQ_W-1]}}, push_ahead};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_base_q    <= '0;
      retire_seq_last_q <= '0;
    end else begin
      retired_base_q    <= retired;
      retire_seq_last_q <= tracker_regs_retire_seq;
    end
  end

  // shadow of the register queue holding the barriers on the same scale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr_q    <= '0;
      shadow_rd_q    <= '0;
      shadow_count_q <= '0;
    end else if (!host_link_up) begin
      shadow_wr_q    <= '0;
      shadow_rd_q    <= '0;
      shadow_count_q <= '0;
    end else begin
      if (queue_push) begin
        shadow_wr_q <= shadow_wr_q + 1'b1;
      end
      if (queue_pop) begin
        shadow_rd_q <= shadow_rd_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + (PTR_W + 1)'(queue_push) - (PTR_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      barrier_q[shadow_wr_q] <= push_barrier;
    end
  end

  assign head_lag = $signed({1'b0, retired}) - $signed({1'b0, barrier_q[shadow_rd_q]});

  assert property (@(posedge clk) disable iff (!rst_n) queue_empty == (shadow_count_q == '0));

  // the wrap-safe compare is only valid while the barrier trails the retire sequence by less than half the range
  assert property (@(posedge clk) disable iff (!rst_n)
      !queue_empty && head_peer_visible |-> head_lag < $signed(33'(HALF_RANGE)));

  barrier_wait: cover property (@(posedge clk) disable iff (!rst_n)
      !queue_empty && host_link_up && head_peer_visible && !head_barrier_met);

  // queue limits and pending messages
  reg_queue_full: cover property (@(posedge clk) disable iff (!rst_n) queue_full);

  pending_sent_on_unmask: cover property (@(posedge clk) disable iff (!rst_n)
      msg_valid_q && outbound_regs_msg_ready && pba_q[msg_vector_q]);

endmodule

bind gdv_regs_host gdv_regs_host_chk u_chk (.*);
