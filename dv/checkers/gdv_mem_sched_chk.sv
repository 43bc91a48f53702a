module gdv_mem_sched_chk
  import gdv_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic [  NUM_HOSTS-1:0]             sched_ingress_row_ready,
    input logic                               tracker_sched_aw_valid,
    input logic                               sched_tracker_drop_valid,
    input logic [  NUM_HOSTS-1:0]             tracker_sched_drop_retire,
    input logic                               mem_awvalid,
    input logic                               mem_awready,
    input logic [   MEM_ID_W-1:0]             mem_awid,
    input logic [ MEM_ADDR_W-1:0]             mem_awaddr,
    input logic [  AXI_LEN_W-1:0]             mem_awlen,
    input logic [ AXI_SIZE_W-1:0]             mem_awsize,
    input logic [AXI_BURST_W-1:0]             mem_awburst,
    input logic                               mem_awuser,
    input logic                               mem_wvalid,
    input logic                               mem_wready,
    input logic [ MEM_DATA_W-1:0]             mem_wdata,
    input logic [ MEM_STRB_W-1:0]             mem_wstrb,
    input logic                               mem_wlast,
    input logic                               mem_arvalid,
    input logic                               mem_arready,
    input logic [   MEM_ID_W-1:0]             mem_arid,
    input logic [ MEM_ADDR_W-1:0]             mem_araddr,
    input logic [  AXI_LEN_W-1:0]             mem_arlen,
    input logic [ AXI_SIZE_W-1:0]             mem_arsize,
    input logic [AXI_BURST_W-1:0]             mem_arburst,
    input logic [  NUM_HOSTS-1:0]             aw_push,
    input logic [  NUM_HOSTS-1:0]             aw_pop,
    input logic [  NUM_HOSTS-1:0]             aw_empty,
    input logic [  NUM_HOSTS-1:0]             aw_full,
    input logic [  NUM_HOSTS-1:0]             ar_push,
    input logic [  NUM_HOSTS-1:0]             ar_grant,
    input logic [  NUM_HOSTS-1:0]             ar_empty,
    input logic [  NUM_HOSTS-1:0]             ar_full,
    input logic [  NUM_HOSTS-1:0]             aw_grant,
    input logic [  NUM_HOSTS-1:0]             aw_drop_grant,
    input logic [  NUM_HOSTS-1:0][WR_TRK_W:0] drop_pending_q
);

  logic [AXI_LEN_W-1:0] w_beat_count_q;

  // beats into the current w burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_count_q <= '0;
    end else if (mem_wvalid && mem_wready) begin
      w_beat_count_q <= mem_wlast ? '0 : w_beat_count_q + 1'b1;
    end
  end

  // nothing valid or ready in reset
  assert property (@(posedge clk) !rst_n |-> !mem_awvalid && !mem_wvalid && !mem_arvalid
                                          && !sched_tracker_drop_valid
                                          && (sched_ingress_row_ready == '0));

  // memory aw, w and ar held with stable payload
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_awvalid && !mem_awready |=> mem_awvalid
      && $stable(
      {mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst, mem_awuser}
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wvalid && !mem_wready |=> mem_wvalid && $stable(
      {mem_wdata, mem_wstrb, mem_wlast}
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_arvalid && !mem_arready |=> mem_arvalid
      && $stable(
      {mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst}
  ));

  // memory bursts of at most one 256-byte block
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_awvalid |-> mem_awlen < AXI_LEN_W'(4) && mem_awsize == MEM_AXI_SIZE
      && mem_awburst == AXI_BURST_INCR && mem_awid < MEM_ID_W'(NUM_HOSTS));

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_arvalid |-> mem_arlen < AXI_LEN_W'(4) && mem_arsize == MEM_AXI_SIZE
      && mem_arburst == AXI_BURST_INCR);

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wvalid && w_beat_count_q == AXI_LEN_W'(3) |-> mem_wlast);

  // queue overflow and underflow
  assert property (@(posedge clk) disable iff (!rst_n) (aw_push & aw_full) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (ar_push & ar_full) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (aw_pop & aw_empty) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (ar_grant & ar_empty) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aw_push) && $onehot0(ar_push));
  assert property (@(posedge clk) disable iff (!rst_n) aw_push != '0 |-> tracker_sched_aw_valid);

  // arbitration
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      aw_grant
  ) && $onehot0(
      aw_drop_grant
  ) && $onehot0(
      ar_grant
  ));
  assert property (@(posedge clk) disable iff (!rst_n) (aw_grant & aw_drop_grant) == '0);

  // drops and their retires
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assert property (@(posedge clk) disable iff (!rst_n) aw_grant[h] |-> drop_pending_q[h] == '0);

    assert property (@(posedge clk) disable iff (!rst_n)
      tracker_sched_drop_retire[h] |-> drop_pending_q[h] != '0);

    assert property (@(posedge clk) disable iff (!rst_n)
      aw_drop_grant[h] |-> drop_pending_q[h] != '1);
  end

endmodule

bind gdv_mem_sched gdv_mem_sched_chk u_chk (.*);
