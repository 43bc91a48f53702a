module gdv_outbound_port_chk
  import gdv_pkg::*;
  import gdv_outbound_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      host_up,
    input logic                      job_push,
    input logic                      job_full,
    input logic                      job_pop,
    input logic                      job_empty,
    input logic                      fw_aw_grant,
    input logic                      fw_aw_fake,
    input logic                      wr_done,
    input logic [OUT_INFLIGHT_W-1:0] wr_outstanding_q,
    input logic                      ar_grant,
    input logic                      ar_fake,
    input logic                      rd_done,
    input logic [OUT_INFLIGHT_W-1:0] rd_outstanding_q,
    input logic                      aw_load,
    input logic                      aw_valid_q,
    input logic                      hout_awready,
    input logic                      rec_take,
    input logic                      rec_msg_valid_q
);

  // job queue and outstanding counts stay in range
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> !job_full);
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> !job_empty);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_done |-> (wr_outstanding_q != '0) || fw_aw_grant);
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done |-> (rd_outstanding_q != '0) || ar_grant);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_outstanding_q <= OUT_INFLIGHT_W'(OUT_INFLIGHT));
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_outstanding_q <= OUT_INFLIGHT_W'(OUT_INFLIGHT));

  // local answers only with no host response owed
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_aw_fake |-> !host_up && (wr_outstanding_q == '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fake |-> !host_up && (rd_outstanding_q == '0));

  // the aw register is loaded only when free
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> !aw_valid_q || hout_awready);

  // a record's message follows it, with no firmware aw between
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_msg_valid_q |-> !fw_aw_grant && !rec_take);

endmodule

bind gdv_outbound_port gdv_outbound_port_chk u_chk (.*);
