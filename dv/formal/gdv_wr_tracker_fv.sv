module gdv_wr_tracker_fv
  import gdv_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic    [NUM_HOSTS-1:0]                         host_link_up,
    input logic    [NUM_HOSTS-1:0]                         seg_valid,
    input seg_op_e [NUM_HOSTS-1:0]                         seg_op,
    input logic    [NUM_HOSTS-1:0]                         seg_last,
    input logic    [NUM_HOSTS-1:0]                         seg_stale,
    input logic    [NUM_HOSTS-1:0][BLOCK_LSB-BEAT_LSB-1:0] seg_beat,
    input logic    [NUM_HOSTS-1:0][        SEG_BEAT_W-1:0] seg_beats,
    input logic    [NUM_HOSTS-1:0][                   1:0] seg_window,
    input logic    [NUM_HOSTS-1:0][           GROUP_W-1:0] seg_group,
    input logic    [NUM_HOSTS-1:0]                         seg_persistent,
    input logic    [NUM_HOSTS-1:0][         RD_SLOT_W-1:0] seg_rd_slot,
    input logic    [NUM_HOSTS-1:0]                         sched_tracker_aw_afull,
    input logic    [NUM_HOSTS-1:0]                         sched_tracker_ar_afull,
    input logic                                            sched_tracker_drop_valid,
    input logic    [ WR_TRK_W-1:0]                         sched_tracker_drop_tracker,
    input logic                                            route_tracker_b_valid,
    input mem_b_t                                          route_tracker_b,
    input logic    [NUM_HOSTS-1:0]                         route_tracker_rd_free_valid,
    input logic    [NUM_HOSTS-1:0][          RD_TRK_W-1:0] route_tracker_rd_free_tracker,
    input logic    [NUM_HOSTS-1:0][        NUM_GROUPS-1:0] flush_tracker_epoch_free,
    input logic    [NUM_HOSTS-1:0]                         regs_tracker_op_afull
);

  seg_t [NUM_HOSTS-1:0] ingress_tracker_seg;

  // address bits above the block only feed the line hash, which the proof cuts out
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_seg
    always_comb begin
      ingress_tracker_seg[h]                            = '0;
      ingress_tracker_seg[h].op                         = seg_op[h];
      ingress_tracker_seg[h].last                       = seg_last[h];
      ingress_tracker_seg[h].stale                      = seg_stale[h];
      ingress_tracker_seg[h].addr[BLOCK_LSB-1:BEAT_LSB] = seg_beat[h];
      ingress_tracker_seg[h].beats                      = seg_beats[h];
      ingress_tracker_seg[h].window                     = WIN_W'(seg_window[h]);
      ingress_tracker_seg[h].group                      = seg_group[h];
      ingress_tracker_seg[h].persistent                 = seg_persistent[h];
      ingress_tracker_seg[h].rd_slot                    = seg_rd_slot[h];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  gdv_wr_tracker u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .host_link_up                  (host_link_up),
      .ingress_tracker_seg_valid     (seg_valid),
      .ingress_tracker_seg           (ingress_tracker_seg),
      .tracker_ingress_seg_ready     (),
      .tracker_sched_aw_valid        (),
      .tracker_sched_aw              (),
      .sched_tracker_aw_afull        (sched_tracker_aw_afull),
      .tracker_sched_ar_valid        (),
      .tracker_sched_ar              (),
      .sched_tracker_ar_afull        (sched_tracker_ar_afull),
      .sched_tracker_drop_valid      (sched_tracker_drop_valid),
      .sched_tracker_drop_tracker    (sched_tracker_drop_tracker),
      .tracker_sched_drop_retire     (),
      .route_tracker_b_valid         (route_tracker_b_valid),
      .route_tracker_b               (route_tracker_b),
      .tracker_route_rd_alloc_valid  (),
      .tracker_route_rd_alloc        (),
      .route_tracker_rd_free_valid   (route_tracker_rd_free_valid),
      .route_tracker_rd_free_tracker (route_tracker_rd_free_tracker),
      .tracker_ingress_win_dec_valid (),
      .tracker_ingress_win_dec_window(),
      .tracker_flush_op_valid        (),
      .tracker_flush_op              (),
      .tracker_flush_epoch_busy      (),
      .tracker_flush_epoch_err       (),
      .tracker_flush_grp_err_set     (),
      .flush_tracker_epoch_free      (flush_tracker_epoch_free),
      .tracker_regs_op_valid         (),
      .tracker_regs_op               (),
      .regs_tracker_op_afull         (regs_tracker_op_afull),
      .tracker_regs_retire_seq       (),
      .tracker_regs_mem_err          (),
      .tracker_regs_err_count        (),
      .tracker_drain_idle            (),
      .tracker_drain_busy            (),
      .tracker_drain_trackers        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
