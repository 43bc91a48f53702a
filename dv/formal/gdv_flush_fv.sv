module gdv_flush_fv
  import gdv_pkg::*;
(
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic    [  NUM_HOSTS-1:0]                                 host_link_up,
    input logic                                                      op_valid,
    input logic    [     HOST_W-1:0]                                 op_host,
    input seg_op_e                                                   op_kind,
    input logic    [    GROUP_W-1:0]                                 op_group,
    input logic    [    EPOCH_W-1:0]                                 op_epoch,
    input logic    [FLUSH_TAG_W-1:0]                                 op_tag,
    input logic    [  RD_SLOT_W-1:0]                                 op_rd_slot,
    input logic    [            1:0]                                 op_grp_reg,
    input logic    [            3:0]                                 op_wdata,
    input logic                                                      op_stale,
    input logic    [  NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy,
    input logic    [  NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err,
    input logic    [  NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 tracker_flush_grp_err_set,
    input logic    [  NUM_HOSTS-1:0]                                 ingress_flush_clear_mark,
    input logic    [  NUM_HOSTS-1:0][   GROUP_W-1:0]                 ingress_flush_clear_group,
    input logic    [  NUM_HOSTS-1:0]                                 outbound_flush_rec_ready
);

  flush_op_t tracker_flush_op;

  // group register writes reach the four writable offsets, with small data
  always_comb begin
    tracker_flush_op            = '0;
    tracker_flush_op.host       = op_host;
    tracker_flush_op.op         = op_kind;
    tracker_flush_op.group      = op_group;
    tracker_flush_op.epoch      = op_epoch;
    tracker_flush_op.tag        = op_tag;
    tracker_flush_op.rd_slot    = op_rd_slot;
    tracker_flush_op.reg_offset = HREG_GRP_BASE + REG_OFFSET_W'({op_grp_reg, 2'b00});
    tracker_flush_op.reg_wdata  = REG_DATA_W'(op_wdata);
    tracker_flush_op.stale      = op_stale;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  gdv_flush u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_link_up             (host_link_up),
      .tracker_flush_op_valid   (op_valid),
      .tracker_flush_op         (tracker_flush_op),
      .tracker_flush_epoch_busy (tracker_flush_epoch_busy),
      .tracker_flush_epoch_err  (tracker_flush_epoch_err),
      .tracker_flush_grp_err_set(tracker_flush_grp_err_set),
      .ingress_flush_clear_mark (ingress_flush_clear_mark),
      .ingress_flush_clear_group(ingress_flush_clear_group),
      .flush_tracker_epoch_free (),
      .flush_route_rsp_valid    (),
      .flush_route_rsp          (),
      .flush_regs_grp_state     (),
      .flush_outbound_rec_valid (),
      .flush_outbound_rec       (),
      .outbound_flush_rec_ready (outbound_flush_rec_ready),
      .flush_drain_idle         (),
      .flush_drain_busy         (),
      .flush_drain_last_err     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
