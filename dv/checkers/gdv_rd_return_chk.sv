module gdv_rd_return_chk
  import gdv_pkg::*;
  import gdv_route_pkg::*;
#(
    localparam int unsigned QUEUE_COUNT_W = $clog2(ROW_QUEUE_DEPTH + 1),
    localparam int unsigned QUEUE_PTR_W   = $clog2(ROW_QUEUE_DEPTH)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        cur_valid_q,
    input logic                                        cur_last_q,
    input logic                                        cur_finish,
    input logic                                        pick_fire,
    input logic                                        queue_room,
    input logic                                        row_fire,
    input logic                                        queue_pop,
    input logic                                        head_ready,
    input logic [  QUEUE_COUNT_W-1:0]                  queue_count_q,
    input logic [ROW_QUEUE_DEPTH-1:0]                  fetched_q,
    input logic [ROW_QUEUE_DEPTH-1:0]                  inflight_q,
    input logic [                1:0]                  return_buffer_rd_req,
    input logic [                1:0][ RBUF_ROW_W-1:0] return_buffer_rd_row,
    input logic [                1:0]                  buffer_return_rd_grant,
    input logic [                1:0][QUEUE_PTR_W-1:0] fetch_entry,
    input logic                                        pop_free,
    input logic                                        dispose_free,
    input logic                                        discard_return_free_valid_a2,
    input logic                                        return_table_discard_valid
);

  // slot hand-over on the last row, as the look-ahead predicts
  assert property (@(posedge clk) disable iff (!rst_n)
    cur_valid_q |-> cur_finish == (cur_last_q && queue_room));
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire && cur_valid_q |-> cur_finish);

  // row queue
  assert property (@(posedge clk) disable iff (!rst_n)
    row_fire |-> queue_count_q < QUEUE_COUNT_W'(ROW_QUEUE_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> head_ready);
  assert property (@(posedge clk) disable iff (!rst_n) (fetched_q & inflight_q) == '0);

  // buffer reads, one per bank, each on its own bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
      buffer_return_rd_grant[b] |-> return_buffer_rd_req[b]);
    assert property (@(posedge clk) disable iff (!rst_n)
      return_buffer_rd_req[b] |-> (return_buffer_rd_row[b][0] == 1'(b)) ||
        ((b == 1) && (return_buffer_rd_row[b][SEG_ROW_W:0] == {1'b1, SEG_ROW_W'(0)})));
  end
  assert property (@(posedge clk) disable iff (!rst_n)
    return_buffer_rd_req == 2'b11 |-> fetch_entry[0] != fetch_entry[1]);

  // one free a cycle, discarded trackers first
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pop_free && (dispose_free || discard_return_free_valid_a2)));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(dispose_free && discard_return_free_valid_a2));
  assert property (@(posedge clk) disable iff (!rst_n)
    return_table_discard_valid |-> cur_valid_q && !dispose_free);

endmodule

bind gdv_rd_return gdv_rd_return_chk u_chk (.*);
