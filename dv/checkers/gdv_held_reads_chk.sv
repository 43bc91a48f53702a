module gdv_held_reads_chk
  import gdv_pkg::*;
  import gdv_tracker_pkg::*;
#(
    localparam int unsigned PTR_W   = $clog2(HELD_READ_DEPTH),
    localparam int unsigned COUNT_W = $clog2(HELD_READ_DEPTH + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             claim,
    input logic                             push,
    input logic                             pop,
    input logic                             head_ready,
    input logic       [       WR_SEQ_W-1:0] retire_seq,
    input held_read_t [HELD_READ_DEPTH-1:0] entry_q,
    input logic       [HELD_READ_DEPTH-1:0] valid_q,
    input logic       [HELD_READ_DEPTH-1:0] reached_q,
    input logic       [          PTR_W-1:0] wr_ptr_q,
    input logic       [          PTR_W-1:0] rd_ptr_q,
    input logic       [        COUNT_W-1:0] count_ahead_q
);

  // fifo never overflows or underflows
  assert property (@(posedge clk) disable iff (!rst_n)
    claim && !pop |-> count_ahead_q < COUNT_W'(HELD_READ_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !valid_q[wr_ptr_q]);
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid_q[rd_ptr_q]);

  // the claimed count runs one push ahead of the entries
  assert property (@(posedge clk) disable iff (!rst_n) claim |=> push);
  assert property (@(posedge clk) disable iff (!rst_n) push |-> $past(claim));
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_ready);

  // entries run on from the read pointer, and an entry not yet reached has 1 to WR_CAP writes ahead
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr_q == PTR_W'(rd_ptr_q + $countones(valid_q)));
  assert property (@(posedge clk) disable iff (!rst_n) count_ahead_q == COUNT_W'($countones(valid_q) + push));

  for (genvar i = 0; i < HELD_READ_DEPTH; i++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[i] == (PTR_W'(i - rd_ptr_q) < $countones(valid_q)));
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[i] && !reached_q[i] |-> WR_SEQ_W'(entry_q[i].barrier - retire_seq - 1'b1) < WR_SEQ_W'(WR_CAP));
  end

  held_reads_full: cover property (@(posedge clk) disable iff (!rst_n) valid_q == '1);

endmodule

bind gdv_held_reads gdv_held_reads_chk u_chk (.*);
