module gdv_wr_order_chk
  import gdv_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(NUM_WR_TRACKERS + 1)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     b_valid,
    input logic [         HOST_W-1:0]               b_host,
    input logic [      NUM_HOSTS-1:0][ COUNT_W-1:0] count_q,
    input logic [NUM_WR_TRACKERS-1:0][WR_TRK_W-1:0] next_q,
    input logic [NUM_WR_TRACKERS-1:0]               mark_q,
    input logic [      NUM_HOSTS-1:0][WR_TRK_W-1:0] head_q,
    input logic [      NUM_HOSTS-1:0][WR_TRK_W-1:0] link_q,
    input logic [      NUM_HOSTS-1:0]               head_mark_q,
    input logic [      NUM_HOSTS-1:0]               head_avail,
    input logic [      NUM_HOSTS-1:0]               head_marked,
    input logic [      NUM_HOSTS-1:0]               head_valid_q,
    input logic [      NUM_HOSTS-1:0]               inflight_q,
    input logic [      NUM_HOSTS-1:0]               refill_q,
    input logic [      NUM_HOSTS-1:0]               retire_drop,
    input logic [      NUM_HOSTS-1:0]               b_fetch,
    input logic [      NUM_HOSTS-1:0]               drop_fetch
);

  // a b always finds its tracker's state read ahead and unmarked
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> count_q[b_host] != '0);
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> head_avail[b_host]);
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> !head_marked[b_host]);

  // one read a cycle on each state port
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(b_fetch));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drop_fetch));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(retire_drop));

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assert property (@(posedge clk) disable iff (!rst_n) count_q[h] <= COUNT_W'(WR_CAP));

    // head state held, or read last cycle on exactly one port, whenever the host has a tracker
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {head_valid_q[h], inflight_q[h], refill_q[h]}
    ));
    assert property (@(posedge clk) disable iff (!rst_n) (count_q[h] != '0) == head_avail[h]);
    assert property (@(posedge clk) disable iff (!rst_n) retire_drop[h] |-> head_marked[h]);

    // head copies agree with the list
    assert property (@(posedge clk) disable iff (!rst_n)
      count_q[h] > COUNT_W'(1) |-> link_q[h] == next_q[head_q[h]]);
    assert property (@(posedge clk) disable iff (!rst_n)
      count_q[h] != '0 |-> head_mark_q[h] == mark_q[head_q[h]]);
  end

endmodule

bind gdv_wr_order gdv_wr_order_chk u_chk (.*);
