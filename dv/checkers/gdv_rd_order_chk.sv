module gdv_rd_order_chk
  import gdv_pkg::*;
  import gdv_route_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             ingress_order_alloc_valid,
    input rd_alloc_t                                        ingress_order_alloc,
    // only the slot fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_trk_alloc_t                                    tracker_order_alloc,
    input reg_rsp_t                                         regs_order_rsp,
    input reg_rsp_t                                         flush_order_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             arrive_order_valid_a2,
    input logic          [RD_SLOT_W-1:0]                    arrive_order_slot_a2,
    input logic                                             arrive_order_seg_a2,
    input logic                                             return_order_done_valid,
    input logic          [RD_SLOT_W-1:0]                    return_order_done_slot,
    input logic          [ RD_SLOTS-1:0]                    allocated_q,
    input logic          [ RD_SLOTS-1:0]                    picked_q,
    input logic          [ RD_SLOTS-1:0]                    done_q,
    input logic          [ RD_SLOTS-1:0]                    fault_q,
    input logic          [ RD_SLOTS-1:0]                    rsp_valid_q,
    input logic          [ RD_SLOTS-1:0]                    seg_last_q,
    input logic          [ RD_SLOTS-1:0][SEGS_PER_SLOT-1:0] seg_valid_q,
    input logic          [ RD_SLOTS-1:0][SEGS_PER_SLOT-1:0] seg_arrived_q,
    input logic          [ RD_SLOTS-1:0]                    tail_q,
    input logic          [ RD_SLOTS-1:0]                    id_match,
    input logic                                             trk_record,
    input logic                                             regs_record,
    input logic                                             flush_record,
    input logic                                             pick_fire,
    input logic          [ RD_SLOTS-1:0]                    pick_onehot_q,
    input logic                                             order_return_pick_valid,
    input logic                                             return_order_pick_ready,
    input logic          [RD_SLOT_W-1:0]                    pick_slot_q,
    input logic          [RD_SLOT_W-1:0]                    oldest_ptr_q,
    input logic          [ RD_SLOTS-1:0]                    upper_q
);

  // ring discipline
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_order_alloc_valid |-> !allocated_q[ingress_order_alloc.slot]);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(id_match));
  assert property (@(posedge clk) disable iff (!rst_n) (tail_q & ~allocated_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (tail_q & picked_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (picked_q & ~allocated_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (done_q & ~picked_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> $onehot(
      pick_onehot_q
  ) && ((pick_onehot_q & (~allocated_q | picked_q)) == '0));
  assert property (@(posedge clk) disable iff (!rst_n) order_return_pick_valid |-> $onehot(
      pick_onehot_q
  ) && pick_onehot_q[pick_slot_q]);
  assert property (@(posedge clk) disable iff (!rst_n)
    order_return_pick_valid && !return_order_pick_ready |=> order_return_pick_valid);
  assert property (@(posedge clk) disable iff (!rst_n) upper_q == ({RD_SLOTS{1'b1}} << oldest_ptr_q));
  assert property (@(posedge clk) disable iff (!rst_n)
    return_order_done_valid |-> picked_q[return_order_done_slot] &&
      !done_q[return_order_done_slot]);

  // slot contents arrive once, into a live slot
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_record |-> allocated_q[tracker_order_alloc.slot] && !picked_q[tracker_order_alloc.slot] &&
      !fault_q[tracker_order_alloc.slot] && !seg_last_q[tracker_order_alloc.slot] &&
      !seg_valid_q[tracker_order_alloc.slot][1]);
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_record |-> allocated_q[regs_order_rsp.slot] && !picked_q[regs_order_rsp.slot] &&
      !rsp_valid_q[regs_order_rsp.slot] && !fault_q[regs_order_rsp.slot]);
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_record |-> allocated_q[flush_order_rsp.slot] && !picked_q[flush_order_rsp.slot] &&
      !rsp_valid_q[flush_order_rsp.slot] && !fault_q[flush_order_rsp.slot]);
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_record && flush_record |-> regs_order_rsp.slot != flush_order_rsp.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
    arrive_order_valid_a2 |-> allocated_q[arrive_order_slot_a2] &&
      seg_valid_q[arrive_order_slot_a2][arrive_order_seg_a2] &&
      !seg_arrived_q[arrive_order_slot_a2][arrive_order_seg_a2]);

endmodule

bind gdv_rd_order gdv_rd_order_chk u_chk (.*);
