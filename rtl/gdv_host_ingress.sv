module gdv_host_ingress
  import gdv_pkg::*;
  import gdv_ingress_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           link_up,
    input  logic                           hin_awvalid,
    output logic                           hin_awready,
    input  logic       [    HOST_ID_W-1:0] hin_awid,
    input  logic       [  HOST_ADDR_W-1:0] hin_awaddr,
    input  logic       [    AXI_LEN_W-1:0] hin_awlen,
    input  logic       [   AXI_SIZE_W-1:0] hin_awsize,
    input  logic       [  AXI_BURST_W-1:0] hin_awburst,
    input  logic       [  HOST_USER_W-1:0] hin_awuser,
    input  logic                           hin_wvalid,
    output logic                           hin_wready,
    input  logic       [  HOST_DATA_W-1:0] hin_wdata,
    input  logic       [  HOST_STRB_W-1:0] hin_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // the beat count from AxLEN finds the last beat
    input  logic                           hin_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           hin_bvalid,
    input  logic                           hin_bready,
    output logic       [    HOST_ID_W-1:0] hin_bid,
    output logic       [   AXI_RESP_W-1:0] hin_bresp,
    input  logic                           hin_arvalid,
    output logic                           hin_arready,
    input  logic       [    HOST_ID_W-1:0] hin_arid,
    input  logic       [  HOST_ADDR_W-1:0] hin_araddr,
    input  logic       [    AXI_LEN_W-1:0] hin_arlen,
    input  logic       [   AXI_SIZE_W-1:0] hin_arsize,
    input  logic       [  AXI_BURST_W-1:0] hin_arburst,
    input  logic       [  HOST_USER_W-1:0] hin_aruser,
    input  win_cfg_t   [  NUM_WINDOWS-1:0] regs_ingress_win_cfg,
    output logic       [  NUM_WINDOWS-1:0] ingress_regs_win_busy,
    output logic                           ingress_tracker_seg_valid,
    output seg_t                           ingress_tracker_seg,
    input  logic                           tracker_ingress_seg_ready,
    output logic                           ingress_sched_row_valid,
    output wrow_t                          ingress_sched_row,
    input  logic                           sched_ingress_row_ready,
    output logic                           ingress_route_rd_alloc_valid,
    output rd_alloc_t                      ingress_route_rd_alloc,
    input  logic                           route_ingress_rd_credit,
    input  logic       [    RD_SLOT_W-1:0] route_ingress_rd_credit_slot,
    input  logic                           tracker_ingress_win_dec_valid,
    input  logic       [        WIN_W-1:0] tracker_ingress_win_dec_window,
    input  logic                           route_ingress_win_dec_valid,
    input  logic       [        WIN_W-1:0] route_ingress_win_dec_window,
    output fault_rec_t                     ingress_regs_fault_head,
    output logic       [FAULT_COUNT_W-1:0] ingress_regs_fault_count,
    output logic                           ingress_regs_fault_push,
    output logic                           ingress_regs_fault_drop,
    input  logic                           regs_ingress_fault_pop,
    output logic                           ingress_flush_clear_mark,
    output logic       [      GROUP_W-1:0] ingress_flush_clear_group,
    input  logic                           drain_ingress_quiesce,
    output logic                           ingress_drain_idle
);

  logic                             link_q;
  logic                             link_served;
  logic                             accept_lookup_valid;
  host_req_t                        accept_lookup_req;
  logic                             accept_lookup_down;
  logic                             accept_lookup_stale;
  logic          [ NUM_WINDOWS-1:0] accept_lookup_mask;
  logic          [ NUM_WINDOWS-1:0] win_enabled;
  logic                             lookup_accept_ready;
  logic                             lookup_stream_push;
  stream_entry_t                    lookup_stream_entry;
  logic                             stream_lookup_full;
  logic          [STREAM_PTR_W-1:0] stream_lookup_slot;
  logic                             lookup_wpath_beat_push;
  wbeat_entry_t                     lookup_wpath_beat_entry;
  logic                             wpath_lookup_beat_full;
  logic                             lookup_wpath_row_push;
  wrow_entry_t                      lookup_wpath_row_entry;
  logic                             wpath_lookup_row_full;
  logic                             lookup_fault_push;
  fault_rec_t                       lookup_fault_rec;
  logic                             fault_lookup_busy;
  logic                             lookup_busy_inc;
  logic          [       WIN_W-1:0] lookup_busy_window;
  logic                             lookup_busy_two;
  logic                             wpath_stream_fill;
  reg_fill_t                        wpath_stream_fill_data;
  logic                             wpath_fault_push;
  fault_rec_t                       wpath_fault_rec;
  logic                             wpath_clear;
  logic          [     GROUP_W-1:0] wpath_clear_group;
  logic                             clear_mark_q;
  logic          [     GROUP_W-1:0] clear_group_q;
  logic                             lookup_drain_idle;
  logic                             stream_drain_idle;
  logic                             wpath_drain_idle;

  // the rise cycle is still answered as link-down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= 1'b1;
    end else begin
      link_q <= link_up;
    end
  end

  assign link_served = link_up && link_q;

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_enabled
    assign win_enabled[w] = regs_ingress_win_cfg[w].en;
  end

  gdv_ingress_accept u_accept (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_served            (link_served),
      .drain_ingress_quiesce  (drain_ingress_quiesce),
      .hin_awvalid            (hin_awvalid),
      .hin_awready            (hin_awready),
      .hin_awid               (hin_awid),
      .hin_awaddr             (hin_awaddr),
      .hin_awlen              (hin_awlen),
      .hin_awsize             (hin_awsize),
      .hin_awburst            (hin_awburst),
      .hin_awuser             (hin_awuser),
      .hin_arvalid            (hin_arvalid),
      .hin_arready            (hin_arready),
      .hin_arid               (hin_arid),
      .hin_araddr             (hin_araddr),
      .hin_arlen              (hin_arlen),
      .hin_arsize             (hin_arsize),
      .hin_arburst            (hin_arburst),
      .hin_aruser             (hin_aruser),
      .route_ingress_rd_credit(route_ingress_rd_credit),
      .win_enabled            (win_enabled),
      .accept_lookup_valid    (accept_lookup_valid),
      .accept_lookup_req      (accept_lookup_req),
      .accept_lookup_down     (accept_lookup_down),
      .accept_lookup_stale    (accept_lookup_stale),
      .accept_lookup_mask     (accept_lookup_mask),
      .lookup_accept_ready    (lookup_accept_ready)
  );

  gdv_ingress_lookup u_lookup (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .link_served                 (link_served),
      .accept_lookup_valid         (accept_lookup_valid),
      .accept_lookup_req           (accept_lookup_req),
      .accept_lookup_down          (accept_lookup_down),
      .accept_lookup_stale         (accept_lookup_stale),
      .accept_lookup_mask          (accept_lookup_mask),
      .lookup_accept_ready         (lookup_accept_ready),
      .regs_ingress_win_cfg        (regs_ingress_win_cfg),
      .lookup_stream_push          (lookup_stream_push),
      .lookup_stream_entry         (lookup_stream_entry),
      .stream_lookup_full          (stream_lookup_full),
      .stream_lookup_slot          (stream_lookup_slot),
      .lookup_wpath_beat_push      (lookup_wpath_beat_push),
      .lookup_wpath_beat_entry     (lookup_wpath_beat_entry),
      .wpath_lookup_beat_full      (wpath_lookup_beat_full),
      .lookup_wpath_row_push       (lookup_wpath_row_push),
      .lookup_wpath_row_entry      (lookup_wpath_row_entry),
      .wpath_lookup_row_full       (wpath_lookup_row_full),
      .lookup_fault_push           (lookup_fault_push),
      .lookup_fault_rec            (lookup_fault_rec),
      .fault_lookup_busy           (fault_lookup_busy),
      .lookup_busy_inc             (lookup_busy_inc),
      .lookup_busy_window          (lookup_busy_window),
      .lookup_busy_two             (lookup_busy_two),
      .ingress_route_rd_alloc_valid(ingress_route_rd_alloc_valid),
      .ingress_route_rd_alloc      (ingress_route_rd_alloc),
      .route_ingress_rd_credit     (route_ingress_rd_credit),
      .route_ingress_rd_credit_slot(route_ingress_rd_credit_slot),
      .lookup_drain_idle           (lookup_drain_idle)
  );

  gdv_ingress_stream u_stream (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .link_served              (link_served),
      .lookup_stream_push       (lookup_stream_push),
      .lookup_stream_entry      (lookup_stream_entry),
      .stream_lookup_full       (stream_lookup_full),
      .stream_lookup_slot       (stream_lookup_slot),
      .wpath_stream_fill        (wpath_stream_fill),
      .wpath_stream_fill_data   (wpath_stream_fill_data),
      .ingress_tracker_seg_valid(ingress_tracker_seg_valid),
      .ingress_tracker_seg      (ingress_tracker_seg),
      .tracker_ingress_seg_ready(tracker_ingress_seg_ready),
      .stream_drain_idle        (stream_drain_idle)
  );

  gdv_ingress_wpath u_wpath (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_served            (link_served),
      .lookup_wpath_beat_push (lookup_wpath_beat_push),
      .lookup_wpath_beat_entry(lookup_wpath_beat_entry),
      .wpath_lookup_beat_full (wpath_lookup_beat_full),
      .lookup_wpath_row_push  (lookup_wpath_row_push),
      .lookup_wpath_row_entry (lookup_wpath_row_entry),
      .wpath_lookup_row_full  (wpath_lookup_row_full),
      .hin_wvalid             (hin_wvalid),
      .hin_wready             (hin_wready),
      .hin_wdata              (hin_wdata),
      .hin_wstrb              (hin_wstrb),
      .hin_bvalid             (hin_bvalid),
      .hin_bready             (hin_bready),
      .hin_bid                (hin_bid),
      .hin_bresp              (hin_bresp),
      .ingress_sched_row_valid(ingress_sched_row_valid),
      .ingress_sched_row      (ingress_sched_row),
      .sched_ingress_row_ready(sched_ingress_row_ready),
      .wpath_stream_fill      (wpath_stream_fill),
      .wpath_stream_fill_data (wpath_stream_fill_data),
      .wpath_fault_push       (wpath_fault_push),
      .wpath_fault_rec        (wpath_fault_rec),
      .wpath_clear            (wpath_clear),
      .wpath_clear_group      (wpath_clear_group),
      .wpath_drain_idle       (wpath_drain_idle)
  );

  gdv_ingress_fault_queue u_fault_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .link_served             (link_served),
      .lookup_fault_push       (lookup_fault_push),
      .lookup_fault_rec        (lookup_fault_rec),
      .fault_lookup_busy       (fault_lookup_busy),
      .wpath_fault_push        (wpath_fault_push),
      .wpath_fault_rec         (wpath_fault_rec),
      .ingress_regs_fault_head (ingress_regs_fault_head),
      .ingress_regs_fault_count(ingress_regs_fault_count),
      .ingress_regs_fault_push (ingress_regs_fault_push),
      .ingress_regs_fault_drop (ingress_regs_fault_drop),
      .regs_ingress_fault_pop  (regs_ingress_fault_pop)
  );

  // nothing accepted is left in this ingress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_drain_idle <= 1'b1;
    end else begin
      ingress_drain_idle <= !accept_lookup_valid && lookup_drain_idle && stream_drain_idle && wpath_drain_idle;
    end
  end

  gdv_ingress_win_busy u_win_busy (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .lookup_busy_inc               (lookup_busy_inc),
      .lookup_busy_window            (lookup_busy_window),
      .lookup_busy_two               (lookup_busy_two),
      .tracker_ingress_win_dec_valid (tracker_ingress_win_dec_valid),
      .tracker_ingress_win_dec_window(tracker_ingress_win_dec_window),
      .route_ingress_win_dec_valid   (route_ingress_win_dec_valid),
      .route_ingress_win_dec_window  (route_ingress_win_dec_window),
      .ingress_regs_win_busy         (ingress_regs_win_busy)
  );

  // clear mark, the cycle after the W handshake of a live GRP_ERR clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_mark_q <= 1'b0;
    end else begin
      clear_mark_q <= wpath_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (wpath_clear) begin
      clear_group_q <= wpath_clear_group;
    end
  end

  assign ingress_flush_clear_mark  = clear_mark_q;
  assign ingress_flush_clear_group = clear_group_q;

endmodule
