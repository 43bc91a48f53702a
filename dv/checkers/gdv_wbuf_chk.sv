module gdv_wbuf_chk
  import gdv_pkg::*;
#(
    localparam int unsigned RING_COUNT_W = $clog2(WBUF_ROWS_PER_HOST) + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_HOSTS-1:0]                   ingress_sched_row_valid,
    input logic [NUM_HOSTS-1:0]                   row_request,
    input logic [NUM_HOSTS-1:0]                   row_grant,
    input logic [NUM_HOSTS-1:0][RING_COUNT_W-1:0] ring_used_q,
    input logic [NUM_HOSTS-1:0][RING_COUNT_W-1:0] ring_unread_q,
    input logic [NUM_HOSTS-1:0][RING_COUNT_W-1:0] ring_dropped_q,
    input logic [NUM_HOSTS-1:0]                   issue_hit,
    input logic [NUM_HOSTS-1:0]                   drop_hit,
    input logic [NUM_HOSTS-1:0]                   sched_wbuf_burst_pop,
    input logic [NUM_HOSTS-1:0]                   read_hit,
    input logic [NUM_HOSTS-1:0]                   burst_push,
    input logic [NUM_HOSTS-1:0]                   burst_pop,
    input logic [NUM_HOSTS-1:0]                   burst_empty,
    input logic [NUM_HOSTS-1:0]                   burst_full,
    input logic [NUM_HOSTS-1:0]                   burst_drop_flag,
    input logic                                   wq_push,
    input logic                                   wq_pop,
    input logic                                   wq_empty,
    input logic                                   wq_full,
    input logic                                   wbuf_sched_wq_full,
    input logic                                   w_out_valid_q,
    input logic                                   w_skid_valid_q,
    input logic                                   read_pending_q
);

  // write port
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_grant));
  assert property (@(posedge clk) disable iff (!rst_n) (row_grant & ~row_request) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
    (row_request & ~ingress_sched_row_valid) == '0);

  // w queue and output stage
  assert property (@(posedge clk) disable iff (!rst_n) !((issue_hit != '0) && wbuf_sched_wq_full));

  assert property (@(posedge clk) disable iff (!rst_n) !(wq_push && wq_full && !wq_pop));
  assert property (@(posedge clk) disable iff (!rst_n) !(wq_pop && wq_empty));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_hit) && $onehot0(drop_hit));
  assert property (@(posedge clk) disable iff (!rst_n) !(w_skid_valid_q && read_pending_q));
  assert property (@(posedge clk) disable iff (!rst_n) w_skid_valid_q |-> w_out_valid_q);

  // per-host ring accounting
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assert property (@(posedge clk) disable iff (!rst_n)
      ring_used_q[h] <= RING_COUNT_W'(WBUF_ROWS_PER_HOST));

    assert property (@(posedge clk) disable iff (!rst_n)
      ring_unread_q[h] + ring_dropped_q[h] <= ring_used_q[h]);

    assert property (@(posedge clk) disable iff (!rst_n) read_hit[h] |-> ring_unread_q[h] != '0);
    assert property (@(posedge clk) disable iff (!rst_n) issue_hit[h] |-> ring_used_q[h] != '0);

    assert property (@(posedge clk) disable iff (!rst_n) !(burst_push[h] && burst_full[h]));
    assert property (@(posedge clk) disable iff (!rst_n) !(burst_pop[h] && burst_empty[h]));

    // a segment leaves only once its whole burst is buffered
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_hit[h] |-> !burst_empty[h] && !burst_drop_flag[h]);

    assert property (@(posedge clk) disable iff (!rst_n)
      drop_hit[h] |-> !burst_empty[h] && burst_drop_flag[h]);

    assert property (@(posedge clk) disable iff (!rst_n)
      sched_wbuf_burst_pop[h] |-> issue_hit[h] || drop_hit[h]);
  end

  logic [NUM_HOSTS-1:0] ring_full;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ring_full[h] = (ring_used_q[h] == RING_COUNT_W'(WBUF_ROWS_PER_HOST));
    end
  end

  wbuf_ring_full: cover property (@(posedge clk) disable iff (!rst_n) ring_full != '0);

endmodule

bind gdv_wbuf gdv_wbuf_chk u_chk (.*);
