module gdv_ingress_stream
  import gdv_pkg::*;
  import gdv_ingress_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             link_served,
    input  logic                             lookup_stream_push,
    input  stream_entry_t                    lookup_stream_entry,
    output logic                             stream_lookup_full,
    output logic          [STREAM_PTR_W-1:0] stream_lookup_slot,
    input  logic                             wpath_stream_fill,
    input  reg_fill_t                        wpath_stream_fill_data,
    output logic                             ingress_tracker_seg_valid,
    output seg_t                             ingress_tracker_seg,
    input  logic                             tracker_ingress_seg_ready,
    output logic                             stream_drain_idle
);

  localparam int unsigned COUNT_W = $clog2(STREAM_DEPTH + 1);
  localparam int unsigned BLOCK_W = WIN_PAGE_LSB - BLOCK_LSB;

  stream_entry_t [STREAM_DEPTH-1:0] entry_q;
  logic          [STREAM_DEPTH-1:0] beat_in_q;
  logic          [STREAM_DEPTH-1:0] dead_q;
  logic          [STREAM_DEPTH-1:0] stale_q;
  logic          [STREAM_PTR_W-1:0] wr_ptr_q;
  logic          [STREAM_PTR_W-1:0] rd_ptr_q;
  logic          [     COUNT_W-1:0] count_q;
  logic                             second_q;
  logic                             out_valid_q;
  seg_t                             out_q;

  stream_entry_t                    head;
  logic                             head_valid;
  logic                             head_stale;
  logic                             head_wait;
  logic                             head_discard;
  logic                             out_free;
  logic                             send;
  logic                             pop;
  seg_t                             send_seg;
  logic          [     BLOCK_W-1:0] second_block;

  assign head = entry_q[rd_ptr_q];
  assign head_valid = (count_q != '0);
  assign head_stale = stale_q[rd_ptr_q] || !link_served;

  // a register write waits for its beat, and is dropped if link-down cut it first
  assign head_wait = head.need_beat && !beat_in_q[rd_ptr_q];
  assign head_discard = head_valid && head.need_beat && (beat_in_q[rd_ptr_q] ? dead_q[rd_ptr_q] : head_stale);

  assign out_free = !out_valid_q || tracker_ingress_seg_ready;
  assign send = head_valid && !head_wait && !head_discard && out_free;
  assign pop = head_discard || (send && (second_q || !head.split));

  assign stream_lookup_full = (count_q == COUNT_W'(STREAM_DEPTH));
  assign stream_lookup_slot = wr_ptr_q;

  // entry storage with in-place register data fill
  for (genvar i = 0; i < STREAM_DEPTH; i++) begin : g_entry
    logic push_here;
    logic fill_here;
    assign push_here = lookup_stream_push && (wr_ptr_q == STREAM_PTR_W'(i));
    assign fill_here = wpath_stream_fill && (wpath_stream_fill_data.slot == STREAM_PTR_W'(i));

    always_ff @(posedge clk) begin
      if (push_here) begin
        entry_q[i] <= lookup_stream_entry;
      end else if (fill_here) begin
        entry_q[i].seg.reg_wdata <= wpath_stream_fill_data.data;
        if (entry_q[i].seg.op == SEG_FLUSH) begin
          entry_q[i].seg.group <= wpath_stream_fill_data.data[16+:GROUP_W];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_in_q[i] <= 1'b0;
        dead_q[i]    <= 1'b0;
        stale_q[i]   <= 1'b0;
      end else if (push_here) begin
        beat_in_q[i] <= 1'b0;
        dead_q[i]    <= 1'b0;
        stale_q[i]   <= !link_served || lookup_stream_entry.seg.stale;
      end else begin
        if (fill_here) begin
          beat_in_q[i] <= 1'b1;
          dead_q[i]    <= wpath_stream_fill_data.dead;
        end
        if (!link_served) begin
          stale_q[i] <= 1'b1;
        end
      end
    end
  end

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      second_q <= 1'b0;
    end else begin
      if (lookup_stream_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (lookup_stream_push != pop) begin
        count_q <= lookup_stream_push ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (pop) begin
        second_q <= 1'b0;
      end else if (send) begin
        second_q <= 1'b1;
      end
    end
  end

  // first or second segment of the head
  assign second_block = head.seg.addr[WIN_PAGE_LSB-1:BLOCK_LSB] + 1'b1;

  always_comb begin
    send_seg       = head.seg;
    send_seg.stale = head_stale;
    if (second_q) begin
      send_seg.addr  = {head.seg.addr[MEM_ADDR_W-1:WIN_PAGE_LSB], second_block, BLOCK_LSB'(0)};
      send_seg.beats = head.second_beats;
      send_seg.last  = 1'b1;
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      out_q <= send_seg;
    end else if (!link_served) begin
      out_q.stale <= 1'b1;
    end
  end

  assign ingress_tracker_seg_valid = out_valid_q;
  assign ingress_tracker_seg       = out_q;
  assign stream_drain_idle         = (count_q == '0) && !out_valid_q;

endmodule
