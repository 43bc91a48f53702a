module gdv_host_ingress_chk
  import gdv_pkg::*;
  import gdv_ingress_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               link_served,
    input logic                                               hin_awready,
    input logic                                               hin_wvalid,
    input logic                                               hin_wready,
    input logic                                               hin_wlast,
    input logic                                               hin_bvalid,
    input logic                                               hin_bready,
    input logic          [    HOST_ID_W-1:0]                  hin_bid,
    input logic          [   AXI_RESP_W-1:0]                  hin_bresp,
    input logic                                               hin_arvalid,
    input logic                                               hin_arready,
    input logic                                               ingress_tracker_seg_valid,
    input seg_t                                               ingress_tracker_seg,
    input logic                                               tracker_ingress_seg_ready,
    input logic                                               ingress_sched_row_valid,
    input wrow_t                                              ingress_sched_row,
    input logic                                               sched_ingress_row_ready,
    input logic                                               ingress_route_rd_alloc_valid,
    input logic                                               route_ingress_rd_credit,
    input logic                                               tracker_ingress_win_dec_valid,
    input logic          [        WIN_W-1:0]                  tracker_ingress_win_dec_window,
    input logic                                               route_ingress_win_dec_valid,
    input logic          [        WIN_W-1:0]                  route_ingress_win_dec_window,
    input logic          [FAULT_COUNT_W-1:0]                  ingress_regs_fault_count,
    input logic                                               ingress_regs_fault_push,
    input logic                                               ingress_regs_fault_drop,
    input logic                                               regs_ingress_fault_pop,
    input logic                                               lookup_stream_push,
    input stream_entry_t                                      lookup_stream_entry,
    input logic                                               stream_lookup_full,
    input logic                                               lookup_wpath_beat_push,
    input wbeat_entry_t                                       lookup_wpath_beat_entry,
    input logic                                               wpath_lookup_beat_full,
    input logic                                               lookup_wpath_row_push,
    input wrow_entry_t                                        lookup_wpath_row_entry,
    input logic                                               wpath_lookup_row_full,
    input logic                                               lookup_fault_push,
    input logic                                               fault_lookup_busy,
    input win_cfg_t      [  NUM_WINDOWS-1:0]                  regs_ingress_win_cfg,
    input logic                                               lookup_busy_inc,
    input logic          [        WIN_W-1:0]                  lookup_busy_window,
    input logic                                               lookup_busy_two,
    input logic          [  NUM_WINDOWS-1:0][WIN_COUNT_W-1:0] win_count,
    input logic                                               win_inc,
    input logic          [        WIN_W-1:0]                  win_inc_window,
    input logic                                               win_inc_two,
    input logic          [  RD_CREDIT_W-1:0]                  rd_credit,
    input logic                                               wpath_beat_last,
    input logic                                               wpath_place,
    input logic                                               wpath_row_empty,
    input logic                                               wpath_b_push,
    input logic                                               wpath_b_full,
    input logic                                               wpath_row_emit,
    input wrow_t                                              wpath_row_next,
    input logic                                               wpath_row_out_full,
    input logic                                               wpath_stream_fill,
    input logic                                               ingress_flush_clear_mark,
    input logic                                               lookup_fire,
    input logic                                               lookup_load,
    input logic                                               lookup_down,
    input logic                                               lookup_stale,
    input logic          [  NUM_WINDOWS-1:0]                  lookup_match,
    input logic          [  NUM_WINDOWS-1:0]                  accept_lookup_mask,
    input logic                                               aw_held,
    input logic                                               aw_fire,
    input logic          [  NUM_WINDOWS-1:0]                  aw_mask,
    input logic                                               ar_held,
    input logic                                               ar_fire,
    input logic          [  NUM_WINDOWS-1:0]                  ar_mask,
    input logic                                               drain_ingress_quiesce
);

  localparam int unsigned AR_INFLIGHT_MAX = 3;
  localparam int unsigned ROW_SHADOW_DEPTH = 4;
  localparam int unsigned ROW_SHADOW_W = $clog2(ROW_SHADOW_DEPTH);

  seg_t                         seg_fixed;
  logic  [                 3:0] ar_inflight_q;
  wrow_t [ROW_SHADOW_DEPTH-1:0] row_shadow_q;
  logic  [    ROW_SHADOW_W-1:0] row_shadow_wr_q;
  logic  [    ROW_SHADOW_W-1:0] row_shadow_rd_q;
  logic                         row_out_pop;
  logic  [    ROW_SHADOW_W-1:0] row_out_count;

  // payload without the stale bit, which may rise while held
  always_comb begin
    seg_fixed       = ingress_tracker_seg;
    seg_fixed.stale = 1'b0;
  end

  // outputs low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !hin_awready && !hin_arready && !hin_wready && !hin_bvalid &&
                   !ingress_tracker_seg_valid && !ingress_sched_row_valid && !ingress_route_rd_alloc_valid);

  // no AW or AR handshake from the drain point on, whatever the link
  a_quiesce_closed :
  assert property (@(posedge clk) disable iff (!rst_n) drain_ingress_quiesce |-> !hin_awready && !hin_arready);

  // valid held until ready
  a_seg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_tracker_seg_valid && !tracker_ingress_seg_ready |=>
                   ingress_tracker_seg_valid && (seg_fixed == $past(
      seg_fixed
  )) && (ingress_tracker_seg.stale || !$past(
      ingress_tracker_seg.stale
  )));

  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_sched_row_valid && !sched_ingress_row_ready |=>
                   ingress_sched_row_valid && $stable(
      ingress_sched_row
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hin_bvalid && !hin_bready |=> hin_bvalid && $stable(
      hin_bid
  ) && $stable(
      hin_bresp
  ));

  // queues never overflow
  a_stream_push :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_stream_push |-> !stream_lookup_full);

  a_beat_push :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_wpath_beat_push |-> !wpath_lookup_beat_full);

  a_row_push :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_wpath_row_push |-> !wpath_lookup_row_full);

  a_fault_source :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_fault_push |-> !fault_lookup_busy);

  a_fault_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_regs_fault_count <= FAULT_COUNT_W'(FAULT_DEPTH));

  a_fault_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_regs_fault_drop |-> ingress_regs_fault_push && !regs_ingress_fault_pop &&
                   (ingress_regs_fault_count == FAULT_COUNT_W'(FAULT_DEPTH)));

  // no fault record while down, and what enters the stream then is stale
  a_down_no_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !link_served |-> !lookup_fault_push && !ingress_regs_fault_push);

  a_down_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !link_served && lookup_stream_push |-> lookup_stream_entry.seg.stale);

  a_down_row_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !link_served && lookup_wpath_row_push |-> lookup_wpath_row_entry.stale);

  // a request handshaken during a link-down leaves no trace at its lookup
  a_down_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_fire && lookup_down |->
                   !lookup_stream_push && !lookup_wpath_row_push && !lookup_busy_inc && !lookup_fault_push &&
                   (!lookup_wpath_beat_push || (lookup_wpath_beat_entry.kind == WKIND_DROP)));

  // stale work pushes no fault record, and its W beats are dropped
  a_stale_no_fault :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_fire && lookup_stale |-> !lookup_fault_push);

  a_stale_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_wpath_beat_push && lookup_stale |-> (lookup_wpath_beat_entry.kind == WKIND_DROP));

  a_stale_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_stream_push |-> (lookup_stream_entry.seg.stale == lookup_stale));

  a_stale_row :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_wpath_row_push |-> (lookup_wpath_row_entry.stale == lookup_stale));

  // a held request keeps only the windows enabled in every cycle since its handshake
  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_mask
    a_aw_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
                     aw_held && !aw_fire && !regs_ingress_win_cfg[w].en |=> !aw_mask[w]);

    a_ar_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ar_held && !ar_fire && !regs_ingress_win_cfg[w].en |=> !ar_mask[w]);

    a_aw_mask_fresh :
    assert property (@(posedge clk) disable iff (!rst_n) aw_fire |=> aw_mask[w]);

    a_ar_mask_fresh :
    assert property (@(posedge clk) disable iff (!rst_n) ar_fire |=> ar_mask[w]);
  end

  a_match_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_load |=> ((lookup_match & ~$past(
      accept_lookup_mask
  )) == '0));

  // a clear mark follows the W handshake that filled a register write, with the link served
  a_clear_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_flush_clear_mark |-> $past(
      hin_wvalid && hin_wready && link_served && wpath_stream_fill
  ));

  // a segment is counted only through an enabled window
  a_busy_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_busy_inc |-> regs_ingress_win_cfg[lookup_busy_window].en);

  // window counts never wrap, with the lookup's increment added a cycle late
  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window
    int unsigned add;
    int unsigned sub;
    assign add = (win_inc && (win_inc_window == WIN_W'(w))) ? (win_inc_two ? 2 : 1) : 0;
    assign sub = ((tracker_ingress_win_dec_valid && (tracker_ingress_win_dec_window == WIN_W'(w))) ? 1 : 0) +
        ((route_ingress_win_dec_valid && (route_ingress_win_dec_window == WIN_W'(w))) ? 1 : 0);

    a_win_under :
    assert property (@(posedge clk) disable iff (!rst_n) int'(win_count[w]) + add >= sub);

    a_win_over :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(win_count[w]) + add - sub < (1 << WIN_COUNT_W));
  end

  // read credits stay within the slot ring
  a_credit_over :
  assert property (@(posedge clk) disable iff (!rst_n)
                   route_ingress_rd_credit |-> (rd_credit < RD_CREDIT_W'(RD_SLOTS)) || (hin_arvalid && hin_arready));

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_credit <= RD_CREDIT_W'(RD_SLOTS));

  // every accepted AR gets exactly one read order entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_inflight_q <= '0;
    end else begin
      ar_inflight_q <= ar_inflight_q + 4'(hin_arvalid && hin_arready) - 4'(ingress_route_rd_alloc_valid);
    end
  end

  a_ar_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) ar_inflight_q <= 4'(AR_INFLIGHT_MAX));

  a_alloc_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_route_rd_alloc_valid |-> (ar_inflight_q != '0));

  // w beats follow AxLEN and land on a row entry
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hin_wvalid && hin_wready |-> (hin_wlast == wpath_beat_last));

  a_b_push :
  assert property (@(posedge clk) disable iff (!rst_n) wpath_b_push |-> !wpath_b_full);

  a_place_row :
  assert property (@(posedge clk) disable iff (!rst_n) wpath_place |-> !wpath_row_empty);

  // row output queue, shadowed to check its order
  assign row_out_pop   = ingress_sched_row_valid && sched_ingress_row_ready;
  assign row_out_count = row_shadow_wr_q - row_shadow_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_shadow_wr_q <= '0;
      row_shadow_rd_q <= '0;
    end else begin
      row_shadow_wr_q <= row_shadow_wr_q + ROW_SHADOW_W'(wpath_row_emit);
      row_shadow_rd_q <= row_shadow_rd_q + ROW_SHADOW_W'(row_out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (wpath_row_emit) begin
      row_shadow_q[row_shadow_wr_q] <= wpath_row_next;
    end
  end

  a_row_out_over :
  assert property (@(posedge clk) disable iff (!rst_n) wpath_row_emit |-> !wpath_row_out_full);

  a_row_out_under :
  assert property (@(posedge clk) disable iff (!rst_n) sched_ingress_row_ready |-> ingress_sched_row_valid);

  a_row_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (row_out_count <= ROW_SHADOW_W'(ROW_OUT_DEPTH)) &&
                   (ingress_sched_row_valid == (row_out_count != '0)) &&
                   (wpath_row_out_full == (row_out_count == ROW_SHADOW_W'(ROW_OUT_DEPTH))));

  a_row_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_sched_row_valid |-> (ingress_sched_row == row_shadow_q[row_shadow_rd_q]));

  // rows and segments are well formed
  a_row_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_sched_row_valid && ingress_sched_row.drop |->
                   ingress_sched_row.burst_last && (ingress_sched_row.strb == '0));

  a_row_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_sched_row_valid && ingress_sched_row.burst_last |-> ingress_sched_row.seg_last);

  a_seg_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_tracker_seg_valid |-> (ingress_tracker_seg.addr[BEAT_LSB-1:0] == '0));

  a_seg_block :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ingress_tracker_seg_valid &&
                   ((ingress_tracker_seg.op == SEG_WRITE) || (ingress_tracker_seg.op == SEG_READ)) |->
                   ({1'b0, ingress_tracker_seg.addr[BLOCK_LSB-1:BEAT_LSB]} +
                    {1'b0, ingress_tracker_seg.beats}) < 4'd8);

endmodule

bind gdv_host_ingress gdv_host_ingress_chk u_chk (
    .*,
    .win_count         (u_win_busy.count_q),
    .win_inc           (u_win_busy.inc_q),
    .win_inc_window    (u_win_busy.inc_window_q),
    .win_inc_two       (u_win_busy.inc_two_q),
    .rd_credit         (u_accept.rd_credit_q),
    .lookup_fire       (u_lookup.fire_s2),
    .lookup_load       (u_lookup.load_s2),
    .lookup_down       (u_lookup.down_s2_q),
    .lookup_stale      (u_lookup.stale_s2),
    .lookup_match      (u_lookup.match_s2_q),
    .aw_held           (u_accept.aw_valid_q),
    .aw_fire           (u_accept.aw_fire),
    .aw_mask           (u_accept.aw_mask_q),
    .ar_held           (u_accept.ar_valid_q),
    .ar_fire           (u_accept.ar_fire),
    .ar_mask           (u_accept.ar_mask_q),
    .wpath_beat_last   (u_wpath.beat_last),
    .wpath_place       (u_wpath.place),
    .wpath_row_empty   (u_wpath.row_empty),
    .wpath_b_push      (u_wpath.beat_pop),
    .wpath_b_full      (u_wpath.b_full),
    .wpath_row_emit    (u_wpath.row_emit),
    .wpath_row_next    (u_wpath.row_next),
    .wpath_row_out_full(u_wpath.row_out_full)
);
