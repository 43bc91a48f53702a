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
    input logic    [ REG_DATA_W-1:0] peer_host_db_set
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

endmodule

bind gdv_regs_host gdv_regs_host_chk u_chk (.*);
