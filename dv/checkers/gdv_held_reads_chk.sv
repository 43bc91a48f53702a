module gdv_held_reads_chk
  import gdv_pkg::*;
#(
    localparam int unsigned PTR_W   = $clog2(HELD_READ_DEPTH),
    localparam int unsigned COUNT_W = $clog2(HELD_READ_DEPTH + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       claim,
    input logic                       push,
    input logic                       pop,
    input logic                       head_ready,
    input logic [HELD_READ_DEPTH-1:0] valid_q,
    input logic [          PTR_W-1:0] wr_ptr_q,
    input logic [          PTR_W-1:0] rd_ptr_q,
    input logic [        COUNT_W-1:0] count_ahead_q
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

  held_reads_full: cover property (@(posedge clk) disable iff (!rst_n) valid_q == '1);

endmodule

bind gdv_held_reads gdv_held_reads_chk u_chk (.*);
