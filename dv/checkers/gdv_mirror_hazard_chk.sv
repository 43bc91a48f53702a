module gdv_mirror_hazard_chk
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
#(
    localparam int unsigned ENTRIES = MIRROR_ENTRIES,
    localparam int unsigned ENTRY_W = MIRROR_ENTRY_W,
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                               bmem_awvalid,
    input logic                               bmem_awready,
    input logic          [      MEM_ID_W-1:0] bmem_awid,
    input logic          [    MEM_ADDR_W-1:0] bmem_awaddr,
    input logic          [     AXI_LEN_W-1:0] bmem_awlen,
    input logic          [    AXI_SIZE_W-1:0] bmem_awsize,
    input logic          [   AXI_BURST_W-1:0] bmem_awburst,
    input logic                               bmem_awuser,
    input logic                               join_haz_sync,
    input logic                               join_haz_broken,
    input logic          [    MIRROR_IDS-1:0] join_haz_ring_ready,
    input logic                               join_haz_free_valid,
    input logic          [MIRROR_ENTRY_W-1:0] join_haz_free_entry,
    input logic                               fork_haz_ready,
    input logic                               haz_issue_valid,
    input mirror_issue_t                      haz_issue,
    input logic                               haz_regs_held,

    // inside the check
    input logic                                         skid_valid_q,
    input logic                                         stage1_valid_q,
    input logic                                         stage2_take,
    input logic       [ENTRIES-1:0]                     stage1_match,
    input logic                                         forward_hit,
    input logic                                         stage2_valid_q,
    input mirror_aw_t                                   stage2_aw_q,
    input logic                                         forward_q,
    input logic                                         overlap,
    input logic       [ENTRIES-1:0]                     valid_q,
    input logic       [ENTRIES-1:0][   MIRROR_ID_W-1:0] id_q,
    input logic       [ENTRIES-1:0][MIRROR_BLOCK_W-1:0] block_q,
    input logic       [ENTRIES-1:0][       ENTRY_W-1:0] list_q,
    input logic       [ENTRY_W-1:0]                     rd_ptr_q,
    input logic       [ENTRY_W-1:0]                     head_q,
    input logic       [COUNT_W-1:0]                     free_count_q,
    input logic                                         room_q
);

  localparam int unsigned ID_W = MIRROR_ID_W;
  localparam int unsigned BLOCK_W = MIRROR_BLOCK_W;
  localparam int unsigned AW_W = $bits(mirror_aw_t);
  localparam int unsigned STAMP_W = 32;

  // skid entry, stage 1 and stage 2, and one more to catch an overflow
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned IN_FLIGHT_MAX = 3;

  // The first edge is skipped too, because a simulation can start in reset with the synchronized reset still at
  // its random start value.
  logic first_edge_done = 1'b0;

  always @(posedge clk) begin
    first_edge_done <= 1'b1;
  end

  logic                       reset;
  logic                       aw_take;
  mirror_aw_t                 aw_in;
  logic                       stage1_advance;
  logic                       issue_alloc;
  logic         [   ID_W-1:0] stage2_id;
  logic         [BLOCK_W-1:0] stage2_block;
  mirror_kind_e               expected_kind;

  assign reset = !rst_n || !first_edge_done;
  assign aw_take = bmem_awvalid && bmem_awready;
  assign aw_in = '{
          id: bmem_awid,
          addr: bmem_awaddr,
          len: bmem_awlen,
          size: bmem_awsize,
          burst: bmem_awburst,
          persistent: bmem_awuser
      };
  assign stage1_advance = stage1_valid_q && stage2_take;
  assign issue_alloc = haz_issue_valid && haz_issue.aw.persistent;
  assign stage2_id = stage2_aw_q.id[ID_W-1:0];
  assign stage2_block = stage2_aw_q.addr[MEM_ADDR_W-1:BLOCK_LSB];

  always_comb begin
    expected_kind = KIND_PLAIN;
    if (haz_issue.aw.persistent && join_haz_sync) begin
      expected_kind = KIND_MIRRORED;
    end else if (haz_issue.aw.persistent && join_haz_broken) begin
      expected_kind = KIND_BROKEN;
    end
  end

  // outstanding persistent writes, followed from the issue and the frees
  logic [ENTRIES-1:0]              shadow_valid_q;
  logic [ENTRIES-1:0][   ID_W-1:0] shadow_id_q;
  logic [ENTRIES-1:0][BLOCK_W-1:0] shadow_block_q;
  logic [COUNT_W-1:0]              shadow_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
      shadow_count_q <= '0;
    end else begin
      if (join_haz_free_valid) begin
        shadow_valid_q[join_haz_free_entry] <= 1'b0;
      end
      if (issue_alloc) begin
        shadow_valid_q[haz_issue.entry] <= 1'b1;
      end
      shadow_count_q <= shadow_count_q + COUNT_W'(issue_alloc) - COUNT_W'(join_haz_free_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_alloc) begin
      shadow_id_q[haz_issue.entry]    <= stage2_id;
      shadow_block_q[haz_issue.entry] <= stage2_block;
    end
  end

  // table against the shadow, and the true overlap of the write in stage 2
  logic               table_differs;
  logic               true_overlap;
  logic [COUNT_W-1:0] valid_count;

  always_comb begin
    table_differs = (valid_q != shadow_valid_q);
    true_overlap  = 1'b0;
    valid_count   = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      valid_count = valid_count + COUNT_W'(valid_q[i]);
      if (shadow_valid_q[i]) begin
        table_differs = table_differs || (id_q[i] != shadow_id_q[i]) || (block_q[i] != shadow_block_q[i]);
        true_overlap  = true_overlap || ((shadow_id_q[i] != stage2_id) && (shadow_block_q[i] == stage2_block));
      end
    end
  end

  // outputs in reset, from its second cycle because a simulation can start in reset without an edge on it
  assert property (@(posedge clk) !rst_n [* 2] |-> !bmem_awready && !haz_issue_valid && !haz_regs_held);

  // aw taken only into room in stage 1, ready from a flop
  assert property (@(posedge clk) disable iff (reset) bmem_awready |-> !skid_valid_q);
  assert property (@(posedge clk) disable iff (reset) skid_valid_q |-> stage1_valid_q);
  assert property (@(posedge clk) disable iff (reset) $rose(rst_n) |-> !bmem_awready);

  // issue contract
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |-> stage2_valid_q && fork_haz_ready);
  assert property (@(posedge clk) disable iff (reset)
      haz_issue_valid |-> join_haz_ring_ready[haz_issue.aw.id[ID_W-1:0]]);
  assert property (@(posedge clk) disable iff (reset) issue_alloc |-> room_q && (shadow_count_q < COUNT_W'(ENTRIES)));
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |-> haz_issue.kind == expected_kind);
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |-> haz_issue.aw == stage2_aw_q);

  // no mirrored write over an outstanding persistent write of another id to its block
  assert property (@(posedge clk) disable iff (reset)
      haz_issue_valid && (haz_issue.kind == KIND_MIRRORED) |-> !true_overlap);

  // held exactly on a true overlap of a write that would be mirrored
  assert property (@(posedge clk) disable iff (reset)
      haz_regs_held == (stage2_valid_q && stage2_aw_q.persistent && join_haz_sync && true_overlap));
  assert property (@(posedge clk) disable iff (reset) haz_regs_held |-> !haz_issue_valid);
  assert property (@(posedge clk) disable iff (reset) stage2_valid_q |-> overlap == true_overlap);

  // entries: one write each, freed only while in use, and counted
  assert property (@(posedge clk) disable iff (reset) issue_alloc |-> !shadow_valid_q[haz_issue.entry]);
  assert property (@(posedge clk) disable iff (reset) join_haz_free_valid |-> shadow_valid_q[join_haz_free_entry]);
  assert property (@(posedge clk) disable iff (reset) !table_differs);
  assert property (@(posedge clk) disable iff (reset) valid_count == shadow_count_q);
  assert property (@(posedge clk) disable iff (reset) free_count_q == COUNT_W'(ENTRIES) - shadow_count_q);
  assert property (@(posedge clk) disable iff (reset) room_q == (free_count_q != '0));
  assert property (@(posedge clk) disable iff (reset) room_q |-> head_q == list_q[rd_ptr_q]);
  assert property (@(posedge clk) disable iff (reset) haz_issue.entry == head_q);

  // writes leave in aw order, two cycles after the handshake at the earliest
  logic [  QUEUE_DEPTH-1:0][   AW_W-1:0] queue_aw_q;
  logic [  QUEUE_DEPTH-1:0][STAMP_W-1:0] queue_stamp_q;
  logic [  QUEUE_PTR_W-1:0]              queue_rd_q;
  logic [  QUEUE_PTR_W-1:0]              queue_wr_q;
  logic [QUEUE_COUNT_W-1:0]              queue_count_q;
  logic [      STAMP_W-1:0]              cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
      cycle_q       <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (aw_take) begin
        queue_aw_q[queue_wr_q]    <= aw_in;
        queue_stamp_q[queue_wr_q] <= cycle_q;
        queue_wr_q                <= queue_wr_q + 1'b1;
      end
      if (haz_issue_valid) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(aw_take) - QUEUE_COUNT_W'(haz_issue_valid);
    end
  end

  assert property (@(posedge clk) disable iff (reset) queue_count_q <= QUEUE_COUNT_W'(IN_FLIGHT_MAX));
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |-> queue_count_q != '0);
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |-> haz_issue.aw == queue_aw_q[queue_rd_q]);
  assert property (@(posedge clk) disable iff (reset)
      haz_issue_valid |-> cycle_q - queue_stamp_q[queue_rd_q] >= STAMP_W'(2));

  // special cases of the check
  hold_released_by_free :
  cover property (@(posedge clk) disable iff (reset)
      haz_regs_held && join_haz_free_valid ##1 stage2_valid_q && join_haz_sync && !haz_regs_held);
  forward_hold :
  cover property (@(posedge clk) disable iff (reset) forward_hit ##1 haz_regs_held);
  free_in_compare :
  cover property (@(posedge clk) disable iff (reset)
      stage1_advance && join_haz_free_valid && stage1_match[join_haz_free_entry]);
  free_in_compare_released :
  cover property (@(posedge clk) disable iff (reset)
      stage1_advance && join_haz_free_valid && stage1_match[join_haz_free_entry]
      && ((stage1_match & ~(ENTRIES'(1) << join_haz_free_entry)) == '0) && !forward_hit
      ##1 stage2_aw_q.persistent && join_haz_sync && haz_issue_valid);
  table_full :
  cover property (@(posedge clk) disable iff (reset) stage2_valid_q && stage2_aw_q.persistent && !room_q);
  last_entry_swapped :
  cover property (@(posedge clk) disable iff (reset)
      issue_alloc && join_haz_free_valid && (free_count_q == COUNT_W'(1)));
  hold_ends_out_of_sync :
  cover property (@(posedge clk) disable iff (reset)
      haz_regs_held ##1 haz_issue_valid && overlap && (haz_issue.kind != KIND_MIRRORED));
  forward_unheld_out_of_sync :
  cover property (@(posedge clk) disable iff (reset) forward_q && stage2_valid_q && haz_issue_valid && !join_haz_sync);
  aw_backpressure :
  cover property (@(posedge clk) disable iff (reset) bmem_awvalid && !bmem_awready);
  aw_stream :
  cover property (@(posedge clk) disable iff (reset) (aw_take && haz_issue_valid) [* 8]);

endmodule

bind gdv_mirror_hazard gdv_mirror_hazard_chk u_chk (.*);
