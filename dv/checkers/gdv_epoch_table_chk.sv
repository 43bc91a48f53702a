module gdv_epoch_table_chk
  import gdv_pkg::*;
#(
    localparam int unsigned PENDING_W = $clog2(NUM_EPOCHS + 1)
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     inc_valid,
    input logic [   GROUP_W-1:0]                                    inc_group,
    input logic                                                     close_valid,
    input logic [   GROUP_W-1:0]                                    close_group,
    input logic                                                     dec_valid,
    input logic [   GROUP_W-1:0]                                    dec_group,
    input logic [   EPOCH_W-1:0]                                    dec_epoch,
    input logic [NUM_GROUPS-1:0]                                    free,
    input logic [NUM_GROUPS-1:0][   EPOCH_W-1:0]                    current_q,
    input logic [NUM_GROUPS-1:0][ PENDING_W-1:0]                    pending_q,
    input logic [NUM_GROUPS-1:0][ PENDING_W-1:0]                    pending_ahead_q,
    input logic [NUM_GROUPS-1:0][NUM_EPOCHS-1:0][EPOCH_COUNT_W-1:0] count_q
);

  // a host never holds more writes than its cap, so no epoch can count past it
  localparam int unsigned COUNT_MAX = WR_CAP;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic group_close;

    assign group_close = close_valid && (close_group == GROUP_W'(g));

    // at most four flushes pending, and a free only for a pending one
    assert property (@(posedge clk) disable iff (!rst_n) pending_q[g] <= PENDING_W'(NUM_EPOCHS));
    assert property (@(posedge clk) disable iff (!rst_n)
      group_close && !free[g] |-> pending_q[g] < PENDING_W'(NUM_EPOCHS));
    assert property (@(posedge clk) disable iff (!rst_n) free[g] |-> pending_q[g] != '0);

    // the early count differs only by the close in stage 2
    assert property (@(posedge clk) disable iff (!rst_n)
      pending_ahead_q[g] == pending_q[g] + PENDING_W'(group_close));

    // a write never counts into a closed epoch
    assert property (@(posedge clk) disable iff (!rst_n)
      inc_valid && (inc_group == GROUP_W'(g)) |-> pending_q[g] < PENDING_W'(NUM_EPOCHS));

    // a freed epoch is empty
    assert property (@(posedge clk) disable iff (!rst_n)
      free[g] |-> count_q[g][current_q[g] - EPOCH_W'(pending_q[g])] == '0);

    for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_epoch
      logic epoch_inc;
      logic epoch_dec;

      assign epoch_inc = inc_valid && (inc_group == GROUP_W'(g)) && (current_q[g] == EPOCH_W'(e));
      assign epoch_dec = dec_valid && (dec_group == GROUP_W'(g)) && (dec_epoch == EPOCH_W'(e));

      // counters never wrap
      assert property (@(posedge clk) disable iff (!rst_n)
        epoch_inc && !epoch_dec |-> count_q[g][e] != '1);
      assert property (@(posedge clk) disable iff (!rst_n)
        epoch_dec && !epoch_inc |-> count_q[g][e] != '0);
    end
  end

  logic count_at_max;

  always_comb begin
    count_at_max = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        count_at_max = count_at_max || (count_q[g][e] == EPOCH_COUNT_W'(COUNT_MAX));
      end
    end
  end

  epoch_count_max: cover property (@(posedge clk) disable iff (!rst_n) count_at_max);

endmodule

bind gdv_epoch_table gdv_epoch_table_chk u_chk (.*);
