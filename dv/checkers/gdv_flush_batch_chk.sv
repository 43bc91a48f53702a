module gdv_flush_batch_chk (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic join_valid,
    input logic open_q,
    input logic err_change
);

  // a join into an open batch of the same status makes a batch of two or more flushes
  batch_of_two: cover property (@(posedge clk) disable iff (!rst_n)
    link_up && join_valid && open_q && !err_change);

endmodule

bind gdv_flush_batch gdv_flush_batch_chk u_chk (.*);
