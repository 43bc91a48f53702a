module gdv_outbound_port_chk
  import gdv_pkg::*;
  import gdv_outbound_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      host_link_up,
    input logic                      host_up,
    input logic                      fw_aw_empty,
    input logic                      fw_aw_pop,
    input logic                      fw_aw_head_drop,
    input logic                      fw_ar_empty,
    input logic                      fw_ar_pop,
    input logic                      fw_ar_head_drop,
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

  // refused bursts are answered locally with no host response owed, and granted ones are unmarked
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_aw_fake |-> fw_aw_head_drop && (wr_outstanding_q == '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fake |-> fw_ar_head_drop && (rd_outstanding_q == '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_aw_grant |-> !fw_aw_head_drop && host_up);
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_grant |-> !fw_ar_head_drop && host_up);

  // a queued burst that sees the link down stays marked until it leaves
  assert property (@(posedge clk) disable iff (!rst_n)
      !fw_aw_empty && !fw_aw_pop && (!host_link_up || fw_aw_head_drop) |=> fw_aw_head_drop);
  assert property (@(posedge clk) disable iff (!rst_n)
      !fw_ar_empty && !fw_ar_pop && (!host_link_up || fw_ar_head_drop) |=> fw_ar_head_drop);

  // the aw register is loaded only when free
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> !aw_valid_q || hout_awready);

  // a record's message follows it, with no firmware aw between
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_msg_valid_q |-> !fw_aw_grant && !rec_take);

endmodule

bind gdv_outbound_port gdv_outbound_port_chk u_chk (.*);
