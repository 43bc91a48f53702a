`include "gdv_prop_defs.svh"

module gdv_mirror_hazard_prop
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
#(
    localparam int unsigned ENTRIES = MIRROR_ENTRIES,
    localparam int unsigned ENTRY_W = MIRROR_ENTRY_W,
    localparam int unsigned ID_W = MIRROR_ID_W,
    localparam int unsigned BLOCK_W = MIRROR_BLOCK_W,
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                           join_haz_sync,
    input logic                           join_haz_broken,
    input logic          [MIRROR_IDS-1:0] join_haz_ring_ready,
    input logic                           join_haz_free_valid,
    input logic          [   ENTRY_W-1:0] join_haz_free_entry,
    input logic                           haz_issue_valid,
    input mirror_issue_t                  haz_issue,

    // inside the check
    input logic                                  stage2_valid_q,
    input mirror_aw_t                            stage2_aw_q,
    input logic       [ENTRIES-1:0]              stage2_match_q,
    input logic                                  forward_q,
    input logic       [ENTRY_W-1:0]              forward_entry_q,
    input logic       [ENTRIES-1:0]              valid_q,
    input logic       [ENTRIES-1:0][   ID_W-1:0] id_q,
    input logic       [ENTRIES-1:0][BLOCK_W-1:0] block_q,
    input logic       [ENTRIES-1:0][ENTRY_W-1:0] list_q,
    input logic       [ENTRY_W-1:0]              rd_ptr_q,
    input logic       [ENTRY_W-1:0]              wr_ptr_q,
    input logic       [ENTRY_W-1:0]              head_q,
    input logic       [COUNT_W-1:0]              free_count_q,
    input logic                                  room_q
);

  logic [   ID_W-1:0] issue_id;
  logic [BLOCK_W-1:0] issue_block;
  logic               issue_persistent;

  assign issue_id         = haz_issue.aw.id[ID_W-1:0];
  assign issue_block      = haz_issue.aw.addr[MEM_ADDR_W-1:BLOCK_LSB];
  assign issue_persistent = haz_issue_valid && haz_issue.aw.persistent;

  // persistent writes outstanding from the issue to their B at the bridge, by the entry they were given
  logic [ENTRIES-1:0]              open_q;
  logic [ENTRIES-1:0][   ID_W-1:0] open_id_q;
  logic [ENTRIES-1:0][BLOCK_W-1:0] open_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (join_haz_free_valid) begin
        open_q[join_haz_free_entry] <= 1'b0;
      end
      if (issue_persistent) begin
        open_q[haz_issue.entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_persistent) begin
      open_id_q[haz_issue.entry]    <= issue_id;
      open_block_q[haz_issue.entry] <= issue_block;
    end
  end

  // the completion side: one state, and a free only for an outstanding persistent write
  `GDV_ASSUME(one_state, !(join_haz_sync && join_haz_broken))
  `GDV_ASSUME(free_open, !join_haz_free_valid || open_q[join_haz_free_entry])

  // no mirrored write leaves over an outstanding persistent write of another id to its block
  logic overlap_open;

  always_comb begin
    overlap_open = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      overlap_open = overlap_open || (open_q[i] && (open_id_q[i] != issue_id) && (open_block_q[i] == issue_block));
    end
  end

  // what the completion side assumes of a write that leaves
  mirror_kind_e kind_expected;

  always_comb begin
    kind_expected = KIND_PLAIN;
    if (haz_issue.aw.persistent && join_haz_sync) begin
      kind_expected = KIND_MIRRORED;
    end else if (haz_issue.aw.persistent && join_haz_broken) begin
      kind_expected = KIND_BROKEN;
    end
  end

  `GDV_PROVE(issue_ring_ready, !haz_issue_valid || join_haz_ring_ready[issue_id])
  `GDV_PROVE(issue_kind, !haz_issue_valid || (haz_issue.kind == kind_expected))

  `GDV_PROVE(mirrored_apart, !(haz_issue_valid && (haz_issue.kind == KIND_MIRRORED) && overlap_open))
  `GDV_PROVE(entry_unused, !issue_persistent || !open_q[haz_issue.entry])

`ifdef FORMAL
  // invariants of the induction: the table and the free list against the outstanding writes
  logic               table_ok;
  logic               list_ok;
  logic               stage_ok;
  logic [COUNT_W-1:0] open_count;
  logic [ENTRIES-1:0] listed;

  always_comb begin
    logic [ENTRY_W-1:0] entry;
    table_ok   = (valid_q == open_q);
    open_count = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      open_count = open_count + COUNT_W'(open_q[i]);
      if (open_q[i]) begin
        table_ok = table_ok && (id_q[i] == open_id_q[i]) && (block_q[i] == open_block_q[i]);
      end
    end

    list_ok = (free_count_q == COUNT_W'(ENTRIES) - open_count) && (room_q == (free_count_q != '0))
              && (wr_ptr_q == ENTRY_W'(rd_ptr_q + free_count_q)) && (!room_q || (head_q == list_q[rd_ptr_q]));
    listed = '0;
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      entry = list_q[ENTRY_W'(rd_ptr_q+j)];
      if (j < free_count_q) begin
        list_ok = list_ok && !open_q[entry] && !listed[entry];
        listed[entry] = 1'b1;
      end
    end

    // every outstanding write of another id to the block in stage 2 is matched or forwarded
    stage_ok = 1'b1;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (stage2_valid_q && open_q[i] && (open_id_q[i] != stage2_aw_q.id[ID_W-1:0])
          && (open_block_q[i] == stage2_aw_q.addr[MEM_ADDR_W-1:BLOCK_LSB])) begin
        stage_ok = stage_ok && (stage2_match_q[i] || (forward_q && (forward_entry_q == ENTRY_W'(i))));
      end
    end
  end

  `GDV_PROVE(inv_table, table_ok)
  `GDV_PROVE(inv_free_list, list_ok)
  `GDV_PROVE(inv_stage, stage_ok)
`endif

endmodule

bind gdv_mirror_hazard gdv_mirror_hazard_prop u_prop (.*);
