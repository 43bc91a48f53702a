module gdv_rd_return
  import gdv_pkg::*;
  import gdv_route_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       host_link_up,
    input  logic                                       order_return_pick_valid,
    input  rd_pick_t                                   order_return_pick,
    output logic                                       return_order_pick_ready,
    output logic                                       return_order_done_valid,
    output logic     [  RD_SLOT_W-1:0]                 return_order_done_slot,
    input  logic     [   RD_SLOTS-1:0]                 order_return_stale,
    input  logic                                       arrive_return_valid_a2,
    input  logic     [   RD_TRK_W-1:0]                 arrive_return_tracker_a2,
    input  logic                                       discard_return_free_valid_a2,
    input  logic     [   RD_TRK_W-1:0]                 discard_return_free_tracker_a2,
    input  logic     [      WIN_W-1:0]                 discard_return_free_window_a2,
    output logic                                       return_table_discard_valid,
    output logic     [   RD_TRK_W-1:0]                 return_table_discard_tracker,
    output logic     [            1:0]                 return_buffer_rd_req,
    output logic     [            1:0][RBUF_ROW_W-1:0] return_buffer_rd_row,
    input  logic     [            1:0]                 buffer_return_rd_grant,
    input  logic     [            1:0][AXI_RESP_W-1:0] buffer_return_rd_resp,
    input  logic     [            1:0][MEM_DATA_W-1:0] buffer_return_rd_data,
    output logic                                       route_tracker_rd_free_valid,
    output logic     [   RD_TRK_W-1:0]                 route_tracker_rd_free_tracker,
    output logic                                       route_ingress_win_dec_valid,
    output logic     [      WIN_W-1:0]                 route_ingress_win_dec_window,
    output logic                                       hin_rvalid,
    input  logic                                       hin_rready,
    output logic     [  HOST_ID_W-1:0]                 hin_rid,
    output logic     [HOST_DATA_W-1:0]                 hin_rdata,
    output logic     [ AXI_RESP_W-1:0]                 hin_rresp,
    output logic                                       hin_rlast
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(ROW_QUEUE_DEPTH + 1);
  localparam int unsigned QUEUE_PTR_W = $clog2(ROW_QUEUE_DEPTH);

  // current slot
  logic                                             cur_valid_q;
  // len and seg_arrived are loaded into their own counters
  /* verilator lint_off UNUSEDSIGNAL */
  rd_pick_t                                         cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             cur_seg_q;
  logic      [      SEG_ROW_W-1:0]                  cur_row_q;
  logic      [      AXI_LEN_W-1:0]                  cur_zero_left_q;
  logic                                             cur_rows_done_q;
  logic      [  SEGS_PER_SLOT-1:0]                  cur_dispose_q;
  logic      [  SEGS_PER_SLOT-1:0]                  cur_arrived_q;
  logic                                             cur_last_q;

  logic                                             pick_fire;
  rd_seg_t                                          seg;
  logic      [     SEG_BEAT_W-1:0]                  seg_end;
  logic                                             seg_row_end;
  logic                                             seg_final;
  logic                                             row_half_first;
  logic                                             row_half_last;
  logic                                             row_last;
  logic                                             row_fire;
  logic                                             zero_last;
  logic                                             dispose_active;
  logic                                             dispose_index;
  logic                                             dispose_arrived;
  logic                                             dispose_fire;
  logic                                             dispose_free;
  logic      [  SEGS_PER_SLOT-1:0]                  dispose_next;
  logic                                             rows_done_next;
  logic                                             cur_finish;
  logic                                             cur_ending;
  logic                                             pick_last;
  logic                                             cur_last_next;
  logic      [      AXI_LEN_W-1:0]                  zero_left_next;
  logic      [  SEGS_PER_SLOT-1:0]                  arrive_match;
  rd_entry_t                                        entry_next;
  logic      [    HOST_DATA_W-1:0]                  lane_beat;

  // row queue
  rd_entry_t [ROW_QUEUE_DEPTH-1:0]                  entry_q;
  logic      [ROW_QUEUE_DEPTH-1:0][ MEM_DATA_W-1:0] data_q;
  logic      [ROW_QUEUE_DEPTH-1:0]                  fetched_q;
  logic      [ROW_QUEUE_DEPTH-1:0]                  inflight_q;
  logic      [    QUEUE_PTR_W-1:0]                  queue_wr_ptr_q;
  logic      [    QUEUE_PTR_W-1:0]                  queue_rd_ptr_q;
  logic      [  QUEUE_COUNT_W-1:0]                  queue_count_q;
  logic                                             queue_room;
  logic                                             queue_pop;
  logic      [    QUEUE_PTR_W-1:0]                  fetch_index;
  logic      [                1:0]                  fetch_found;
  logic      [                1:0][QUEUE_PTR_W-1:0] fetch_entry;
  logic      [                1:0]                  fill_valid_q;
  logic      [                1:0][QUEUE_PTR_W-1:0] fill_entry_q;

  // host port
  // the ram flag only steers the fetch
  /* verilator lint_off UNUSEDSIGNAL */
  rd_entry_t                                        head_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             head_ready;
  logic                                             head_free;
  logic                                             out_load;
  logic                                             out_half;
  logic                                             out_row_end;
  logic                                             out_stale;
  logic                                             started_q;
  logic                                             rvalid_q;
  logic      [      HOST_ID_W-1:0]                  rid_q;
  logic      [    HOST_DATA_W-1:0]                  rdata_q;
  logic                                             rstale_q;
  logic      [     AXI_RESP_W-1:0]                  rresp_q;
  logic                                             rlast_q;
  logic      [      RD_SLOT_W-1:0]                  rslot_q;

  // tracker free
  logic                                             pop_free;
  logic                                             free_valid_q;
  logic      [       RD_TRK_W-1:0]                  free_tracker_q;
  logic      [          WIN_W-1:0]                  free_window_q;

  // tracker data within one row
  function automatic logic one_row(input logic odd_first, input logic [SEG_BEAT_W-1:0] beats);
    return (SEG_BEAT_W'(odd_first) + beats) < SEG_BEAT_W'(2);
  endfunction

  // the next slot is taken in the cycle that the current one issues its last row. that row is
  // known one cycle ahead in cur_last_q, to keep the handshake off the row geometry.
  assign cur_ending = cur_last_q && queue_room;
  assign return_order_pick_ready = !cur_valid_q || cur_ending;
  assign pick_fire = order_return_pick_valid && return_order_pick_ready;

  // row geometry of the current tracker. the end beat fits in three bits because a segment
  // stays in its 256-byte block.
  assign seg = cur_q.seg[cur_seg_q];
  assign seg_end = SEG_BEAT_W'(seg.first_beat[0]) + seg.beats;
  assign seg_row_end = (cur_row_q == seg_end[SEG_ROW_W:1]);
  assign seg_final = cur_seg_q || !cur_q.seg_valid[1];
  assign zero_last = (cur_zero_left_q <= AXI_LEN_W'(1));

  always_comb begin
    unique case (cur_q.mode)
      PICK_MEM: begin
        row_half_first = (cur_row_q == '0) ? seg.first_beat[0] : 1'b0;
        row_half_last  = seg_row_end ? seg_end[0] : 1'b1;
        row_last       = seg_row_end && seg_final;
      end
      PICK_ZERO: begin
        row_half_first = 1'b0;
        row_half_last  = (cur_zero_left_q != '0);
        row_last       = zero_last;
      end
      default: begin
        row_half_first = 1'b0;
        row_half_last  = 1'b0;
        row_last       = 1'b1;
      end
    endcase
  end

  // reserve one row a cycle
  assign queue_room = (queue_count_q < QUEUE_COUNT_W'(ROW_QUEUE_DEPTH));

  always_comb begin
    unique case (cur_q.mode)
      PICK_ZERO: row_fire = cur_valid_q && (cur_dispose_q == '0) && !cur_rows_done_q && queue_room;
      default:   row_fire = cur_valid_q && queue_room;
    endcase
  end

  // trackers of an answered slot are settled before its first beat, because once the slot is
  // released an arrival must no longer find it.
  always_comb begin
    for (int i = 0; i < SEGS_PER_SLOT; i++) begin
      arrive_match[i] = arrive_return_valid_a2 && cur_q.seg_valid[i] &&
          (arrive_return_tracker_a2 == cur_q.seg[i].tracker);
    end
  end

  assign dispose_active = cur_valid_q && (cur_q.mode == PICK_ZERO) && (cur_dispose_q != '0);
  assign dispose_index = !cur_dispose_q[0];
  assign dispose_arrived = cur_arrived_q[dispose_index] || arrive_match[dispose_index];
  // hold while the head row could free its tracker. the check leaves out hin_rready so that
  // the host input does not reach the tracker table.
  assign dispose_fire = dispose_active &&
      !(dispose_arrived && (discard_return_free_valid_a2 || (head_ready && head_free)));
  assign dispose_free = dispose_fire && dispose_arrived;
  assign return_table_discard_valid = dispose_fire && !dispose_arrived;
  assign return_table_discard_tracker = cur_q.seg[dispose_index].tracker;

  always_comb begin
    dispose_next = cur_dispose_q;
    if (dispose_fire) begin
      dispose_next[dispose_index] = 1'b0;
    end
  end

  assign rows_done_next = cur_rows_done_q || (row_fire && row_last);

  always_comb begin
    unique case (cur_q.mode)
      PICK_ZERO: cur_finish = rows_done_next && (dispose_next == '0);
      default:   cur_finish = row_fire && row_last;
    endcase
  end

  // last row look-ahead
  always_comb begin
    unique case (order_return_pick.mode)
      PICK_MEM: begin
        pick_last = one_row(order_return_pick.seg[0].first_beat[0], order_return_pick.seg[0].beats) &&
            !order_return_pick.seg_valid[1];
      end
      PICK_ZERO: pick_last = (order_return_pick.seg_valid == '0) && (order_return_pick.len <= AXI_LEN_W'(1));
      default:   pick_last = 1'b1;
    endcase
  end

  assign zero_left_next = row_fire ? cur_zero_left_q - AXI_LEN_W'(2) : cur_zero_left_q;

  always_comb begin
    cur_last_next = cur_last_q;
    if (pick_fire) begin
      cur_last_next = pick_last;
    end else begin
      unique case (cur_q.mode)
        PICK_MEM: begin
          if (row_fire && seg_row_end) begin
            cur_last_next = one_row(cur_q.seg[1].first_beat[0], cur_q.seg[1].beats);
          end else if (row_fire) begin
            cur_last_next = seg_final && (SEG_ROW_W'(cur_row_q + 1'b1) == seg_end[SEG_ROW_W:1]);
          end
        end
        PICK_ZERO: cur_last_next = (dispose_next == '0) && (zero_left_next <= AXI_LEN_W'(1));
        default:   cur_last_next = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_last_q <= 1'b0;
    end else if (pick_fire || cur_valid_q) begin
      cur_last_q <= cur_last_next;
    end
  end

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q     <= 1'b0;
      cur_seg_q       <= 1'b0;
      cur_row_q       <= '0;
      cur_zero_left_q <= '0;
      cur_rows_done_q <= 1'b0;
      cur_dispose_q   <= '0;
      cur_arrived_q   <= '0;
    end else if (pick_fire) begin
      cur_valid_q     <= 1'b1;
      cur_seg_q       <= 1'b0;
      cur_row_q       <= '0;
      cur_zero_left_q <= order_return_pick.len;
      cur_rows_done_q <= 1'b0;
      cur_dispose_q   <= (order_return_pick.mode == PICK_ZERO) ? order_return_pick.seg_valid : '0;
      cur_arrived_q   <= order_return_pick.seg_arrived;
    end else if (cur_valid_q) begin
      if (cur_finish) begin
        cur_valid_q <= 1'b0;
      end
      if (row_fire) begin
        if (cur_q.mode == PICK_MEM && seg_row_end) begin
          cur_seg_q <= 1'b1;
          cur_row_q <= '0;
        end else begin
          cur_row_q <= cur_row_q + 1'b1;
        end
        cur_zero_left_q <= zero_left_next;
      end
      cur_rows_done_q <= rows_done_next;
      cur_dispose_q   <= dispose_next;
      cur_arrived_q   <= cur_arrived_q | arrive_match;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= '0;
    end else if (pick_fire) begin
      cur_q <= order_return_pick;
    end
  end

  always_comb begin
    entry_next.ram = (cur_q.mode == PICK_MEM);
    entry_next.row = {seg.tracker, cur_row_q};
    entry_next.bank = cur_row_q[0] ^ (seg.tracker[0] && one_row(seg.first_beat[0], seg.beats));
    entry_next.slot = cur_q.slot;
    entry_next.id = cur_q.id;
    entry_next.half_first = row_half_first;
    entry_next.half_last = row_half_last;
    entry_next.last = row_last;
    entry_next.free = (cur_q.mode == PICK_MEM) && seg_row_end;
    entry_next.window = seg.window;
    unique case (cur_q.mode)
      PICK_MEM: entry_next.resp = RESP_OKAY;
      PICK_REG: entry_next.resp = cur_q.resp;
      default:  entry_next.resp = RESP_SLVERR;
    endcase
  end

  // register data in its lane
  always_comb begin
    lane_beat = '0;
    if (cur_q.mode == PICK_REG) begin
      for (int l = 0; l < HOST_DATA_W / REG_DATA_W; l++) begin
        if (cur_q.lane == LANE_W'(l)) begin
          lane_beat[l*REG_DATA_W+:REG_DATA_W] = cur_q.data;
        end
      end
    end
  end

  // oldest unfetched row of each bank
  always_comb begin
    fetch_found = '0;
    fetch_entry = '0;
    for (int k = ROW_QUEUE_DEPTH - 1; k >= 0; k--) begin
      fetch_index = queue_rd_ptr_q + QUEUE_PTR_W'(k);
      if ((QUEUE_COUNT_W'(k) < queue_count_q) && entry_q[fetch_index].ram &&
          !fetched_q[fetch_index] && !inflight_q[fetch_index]) begin
        fetch_found[entry_q[fetch_index].bank] = 1'b1;
        fetch_entry[entry_q[fetch_index].bank] = fetch_index;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign return_buffer_rd_req[b] = fetch_found[b];
    assign return_buffer_rd_row[b] = entry_q[fetch_entry[b]].row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= '0;
      fill_entry_q <= '0;
    end else begin
      fill_valid_q <= buffer_return_rd_grant;
      for (int b = 0; b < 2; b++) begin
        if (buffer_return_rd_grant[b]) begin
          fill_entry_q[b] <= fetch_entry[b];
        end
      end
    end
  end

  // queue entries
  for (genvar e = 0; e < ROW_QUEUE_DEPTH; e++) begin : g_entry
    logic push_hit;
    logic [1:0] grant_hit;
    logic [1:0] fill_hit;

    assign push_hit = row_fire && (queue_wr_ptr_q == QUEUE_PTR_W'(e));
    for (genvar b = 0; b < 2; b++) begin : g_bank_hit
      assign grant_hit[b] = buffer_return_rd_grant[b] && (fetch_entry[b] == QUEUE_PTR_W'(e));
      assign fill_hit[b]  = fill_valid_q[b] && (fill_entry_q[b] == QUEUE_PTR_W'(e));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetched_q[e]  <= 1'b0;
        inflight_q[e] <= 1'b0;
      end else if (push_hit) begin
        fetched_q[e]  <= !entry_next.ram;
        inflight_q[e] <= 1'b0;
      end else if (fill_hit != '0) begin
        fetched_q[e]  <= 1'b1;
        inflight_q[e] <= 1'b0;
      end else if (grant_hit != '0) begin
        inflight_q[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push_hit) begin
        entry_q[e] <= entry_next;
        data_q[e]  <= {{(MEM_DATA_W - HOST_DATA_W) {1'b0}}, lane_beat};
      end else if (fill_hit != '0) begin
        entry_q[e].resp <= buffer_return_rd_resp[entry_q[e].bank];
        data_q[e]       <= buffer_return_rd_data[entry_q[e].bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q <= '0;
      queue_rd_ptr_q <= '0;
      queue_count_q  <= '0;
    end else begin
      if (row_fire) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_ptr_q <= queue_rd_ptr_q + 1'b1;
      end
      if (row_fire != queue_pop) begin
        queue_count_q <= row_fire ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
    end
  end

  // unpack rows to beats. a row that frees its tracker waits while a discarded tracker holds
  // the free port.
  assign head_entry = entry_q[queue_rd_ptr_q];
  assign head_ready = (queue_count_q != '0) && fetched_q[queue_rd_ptr_q];
  assign out_half = started_q || head_entry.half_first;
  assign out_row_end = (out_half == head_entry.half_last);
  assign head_free = head_entry.free && out_row_end;
  assign out_load = head_ready && (!rvalid_q || hin_rready) && !(head_free && discard_return_free_valid_a2);
  assign queue_pop = out_load && out_row_end;
  assign pop_free = out_load && head_free;
  assign out_stale = order_return_stale[head_entry.slot] || !host_link_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rstale_q  <= 1'b0;
    end else begin
      if (out_load) begin
        started_q <= !out_row_end;
        rstale_q  <= out_stale;
      end
      if (out_load) begin
        rvalid_q <= 1'b1;
      end else if (hin_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // beats of a slot answered by link down carry no data
  always_ff @(posedge clk) begin
    if (out_load) begin
      rid_q   <= head_entry.id;
      rdata_q <= out_half ? data_q[queue_rd_ptr_q][MEM_DATA_W-1:HOST_DATA_W] : data_q[queue_rd_ptr_q][HOST_DATA_W-1:0];
      rresp_q <= out_stale ? RESP_SLVERR : head_entry.resp;
      rlast_q <= head_entry.last && out_row_end;
      rslot_q <= head_entry.slot;
    end
  end

  assign hin_rvalid = rvalid_q;
  assign hin_rid = rid_q;
  // the data of a stale beat is cleared behind its register, because the stale lookup would
  // otherwise steer every data pin.
  assign hin_rdata = rstale_q ? '0 : rdata_q;
  assign hin_rresp = rresp_q;
  assign hin_rlast = rlast_q;

  assign return_order_done_valid = rvalid_q && hin_rready && rlast_q;
  assign return_order_done_slot = rslot_q;

  // tracker free, discarded trackers first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= discard_return_free_valid_a2 || pop_free || dispose_free;
    end
  end

  always_ff @(posedge clk) begin
    if (discard_return_free_valid_a2) begin
      free_tracker_q <= discard_return_free_tracker_a2;
      free_window_q  <= discard_return_free_window_a2;
    end else if (pop_free) begin
      free_tracker_q <= head_entry.row[RBUF_ROW_W-1:SEG_ROW_W];
      free_window_q  <= head_entry.window;
    end else if (dispose_free) begin
      free_tracker_q <= cur_q.seg[dispose_index].tracker;
      free_window_q  <= cur_q.seg[dispose_index].window;
    end
  end

  assign route_tracker_rd_free_valid   = free_valid_q;
  assign route_tracker_rd_free_tracker = free_tracker_q;
  assign route_ingress_win_dec_valid   = free_valid_q;
  assign route_ingress_win_dec_window  = free_window_q;

endmodule
