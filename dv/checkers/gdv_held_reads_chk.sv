module gdv_held_reads_chk
  import gdv_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(HELD_READ_DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               head_ready,
    input logic [COUNT_W-1:0] count_q
);

  // fifo never overflows or underflows
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count_q < COUNT_W'(HELD_READ_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_ready);

endmodule

bind gdv_held_reads gdv_held_reads_chk u_chk (.*);
