module gdv_trk_pool_chk
  import gdv_pkg::*;
#(
    parameter int unsigned NUM = 256,
    parameter int unsigned RESERVE = 16,
    parameter int unsigned CAP = 128,
    localparam int unsigned COUNT_W = $clog2(NUM + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              alloc_valid,
    input logic [   HOST_W-1:0]              alloc_host,
    input logic [NUM_HOSTS-1:0]              free_valid,
    input logic [  COUNT_W-1:0]              free_count_q,
    input logic [NUM_HOSTS-1:0][COUNT_W-1:0] host_count_q,
    input logic [NUM_HOSTS-1:0]              below_cap_q,
    input logic [NUM_HOSTS-1:0]              below_reserve_q,
    input logic [NUM_HOSTS-1:0]              above_reserve_q,
    input logic [  COUNT_W-1:0]              spare_q,
    input logic                              shared_q
);

  logic [  COUNT_W+1:0]              count_sum;
  logic [NUM_HOSTS-1:0][COUNT_W-1:0] count_ahead;
  logic [  COUNT_W-1:0]              spare;

  always_comb begin
    count_sum = (COUNT_W + 2)'(free_count_q);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      count_sum = count_sum + (COUNT_W + 2)'(host_count_q[h]);
    end
  end

  // the flags match the counts with the stage-2 allocation included
  always_comb begin
    spare = free_count_q - COUNT_W'(alloc_valid);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      count_ahead[h] = host_count_q[h] + COUNT_W'(alloc_valid && (alloc_host == HOST_W'(h)));
      if (count_ahead[h] < COUNT_W'(RESERVE)) begin
        spare = spare - (COUNT_W'(RESERVE) - count_ahead[h]);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) spare_q == spare);
  assert property (@(posedge clk) disable iff (!rst_n) shared_q == (spare_q != '0));

  // free list never underflows and every tracker is accounted for
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_count_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) count_sum == (COUNT_W + 2)'(NUM));

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assert property (@(posedge clk) disable iff (!rst_n) host_count_q[h] <= COUNT_W'(CAP));
    assert property (@(posedge clk) disable iff (!rst_n) free_valid[h] |-> host_count_q[h] != '0);
    assert property (@(posedge clk) disable iff (!rst_n)
      below_cap_q[h] == (count_ahead[h] < COUNT_W'(CAP)));
    assert property (@(posedge clk) disable iff (!rst_n)
      below_reserve_q[h] == (count_ahead[h] < COUNT_W'(RESERVE)));
    assert property (@(posedge clk) disable iff (!rst_n)
      above_reserve_q[h] == (count_ahead[h] > COUNT_W'(RESERVE)));
  end

  // limits reached
  if (NUM == NUM_WR_TRACKERS) begin : g_write_pool
    logic [NUM_HOSTS-1:0] host_at_reserve;
    logic [NUM_HOSTS-1:0] host_at_cap;

    always_comb begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        host_at_reserve[h] = (host_count_q[h] == COUNT_W'(RESERVE));
        host_at_cap[h]     = (host_count_q[h] == COUNT_W'(CAP));
      end
    end

    write_reserve_no_spare: cover property (@(posedge clk) disable iff (!rst_n)
      (host_at_reserve != '0) && !shared_q);
    write_cap: cover property (@(posedge clk) disable iff (!rst_n) host_at_cap != '0);
  end else begin : g_read_pool
    read_pool_empty: cover property (@(posedge clk) disable iff (!rst_n) free_count_q == '0);
  end

endmodule

bind gdv_trk_pool gdv_trk_pool_chk #(
    .NUM    (NUM),
    .RESERVE(RESERVE),
    .CAP    (CAP)
) u_chk (.*);
