module gdv_mirror_hazard
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // bridge aw
    input  logic                   bmem_awvalid,
    output logic                   bmem_awready,
    input  logic [   MEM_ID_W-1:0] bmem_awid,
    input  logic [ MEM_ADDR_W-1:0] bmem_awaddr,
    input  logic [  AXI_LEN_W-1:0] bmem_awlen,
    input  logic [ AXI_SIZE_W-1:0] bmem_awsize,
    input  logic [AXI_BURST_W-1:0] bmem_awburst,
    input  logic                   bmem_awuser,

    // completion side
    input logic                      join_haz_sync,
    input logic                      join_haz_broken,
    input logic [    MIRROR_IDS-1:0] join_haz_ring_ready,
    input logic                      join_haz_free_valid,
    input logic [MIRROR_ENTRY_W-1:0] join_haz_free_entry,

    // writes leaving the check
    input  logic          fork_haz_ready,
    output logic          haz_issue_valid,
    output mirror_issue_t haz_issue,

    output logic haz_regs_held
);

  localparam int unsigned ENTRIES = MIRROR_ENTRIES;
  localparam int unsigned ENTRY_W = MIRROR_ENTRY_W;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned ID_W = MIRROR_ID_W;
  localparam int unsigned BLOCK_W = MIRROR_BLOCK_W;

  function automatic logic [ENTRY_W-1:0] entry_next(input logic [ENTRY_W-1:0] entry);
    return (entry == ENTRY_W'(ENTRIES - 1)) ? '0 : entry + 1'b1;
  endfunction

  // bridge aw, stage 1 and its skid entry
  logic                                    aw_ready_q;
  mirror_aw_t                              aw_in;
  logic                                    aw_take;
  logic                                    skid_valid_q;
  mirror_aw_t                              skid_aw_q;
  logic                                    stage1_valid_q;
  mirror_aw_t                              stage1_aw_q;
  logic                                    stage1_load;
  logic         [   ID_W-1:0]              stage1_id;
  logic         [BLOCK_W-1:0]              stage1_block;
  logic         [ENTRIES-1:0]              stage1_match;
  logic                                    forward_hit;

  // stage 2
  logic                                    stage2_valid_q;
  mirror_aw_t                              stage2_aw_q;
  logic         [   ID_W-1:0]              stage2_id;
  logic         [BLOCK_W-1:0]              stage2_block;
  logic         [ENTRIES-1:0]              stage2_match_q;
  logic                                    forward_q;
  logic         [ENTRY_W-1:0]              forward_entry_q;
  logic                                    forward_free;
  logic                                    overlap;
  logic                                    overlap_hold;
  logic                                    ring_ready;
  logic                                    table_ready;
  logic                                    issue_ready;
  logic                                    stage2_take;
  mirror_kind_e                            issue_kind;

  // overlap table
  logic         [ENTRIES-1:0]              valid_q;
  logic         [ENTRIES-1:0][   ID_W-1:0] id_q;
  logic         [ENTRIES-1:0][BLOCK_W-1:0] block_q;

  // free entries, every entry present after reset
  logic         [ENTRIES-1:0][ENTRY_W-1:0] list_q;
  logic         [ENTRY_W-1:0]              rd_ptr_q;
  logic         [ENTRY_W-1:0]              wr_ptr_q;
  logic         [COUNT_W-1:0]              free_count_q;
  logic                                    room_q;
  logic         [ENTRY_W-1:0]              head_q;
  logic         [ENTRY_W-1:0]              head_after;
  logic         [ENTRY_W-1:0]              head_next;
  logic                                    alloc;
  logic                                    alloc_fill;

  // stage 1 takes the bridge aw, or the one waiting in the skid entry
  assign aw_in = '{
          id: bmem_awid,
          addr: bmem_awaddr,
          len: bmem_awlen,
          size: bmem_awsize,
          burst: bmem_awburst,
          persistent: bmem_awuser
      };
  assign aw_take = bmem_awvalid && aw_ready_q;
  assign bmem_awready = aw_ready_q;

  assign stage2_take = !stage2_valid_q || haz_issue_valid;
  assign stage1_load = !stage1_valid_q || stage2_take;

  // The ready is a flop, so an AW can arrive while stage 1 waits. It goes to the skid entry, and the ready falls
  // until stage 1 has taken it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ready_q     <= 1'b0;
      skid_valid_q   <= 1'b0;
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      aw_ready_q   <= stage1_load || !(skid_valid_q || aw_take);
      skid_valid_q <= !stage1_load && (skid_valid_q || aw_take);
      if (stage1_load) begin
        stage1_valid_q <= skid_valid_q || aw_take;
      end
      if (stage2_take) begin
        stage2_valid_q <= stage1_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      skid_aw_q <= aw_in;
    end
    if (stage1_load) begin
      stage1_aw_q <= skid_valid_q ? skid_aw_q : aw_in;
    end
  end

  assign stage1_id    = stage1_aw_q.id[ID_W-1:0];
  assign stage1_block = stage1_aw_q.addr[MEM_ADDR_W-1:BLOCK_LSB];
  assign stage2_id    = stage2_aw_q.id[ID_W-1:0];
  assign stage2_block = stage2_aw_q.addr[MEM_ADDR_W-1:BLOCK_LSB];

  // stage 1 compare against the table, the stage-2 write forwarded as it leaves
  for (genvar i = 0; i < ENTRIES; i++) begin : g_compare
    assign stage1_match[i] = valid_q[i] && (id_q[i] != stage1_id) && (block_q[i] == stage1_block);
  end

  assign forward_hit = haz_issue_valid && stage2_aw_q.persistent && (stage2_id != stage1_id)
                       && (stage2_block == stage1_block);

  // An entry freed in this cycle still counts in the compare. Stage 2 masks it with the valid bits of its own
  // cycle, and the forwarded entry drops out by its own free.
  assign forward_free = join_haz_free_valid && (join_haz_free_entry == forward_entry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else if (stage2_take) begin
      forward_q <= forward_hit;
    end else if (forward_free) begin
      forward_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_take) begin
      stage2_aw_q     <= stage1_aw_q;
      stage2_match_q  <= stage1_match;
      forward_entry_q <= head_q;
    end
  end

  // stage 2 decision
  assign overlap = ((stage2_match_q & valid_q) != '0) || forward_q;
  assign overlap_hold = stage2_valid_q && stage2_aw_q.persistent && overlap;
  assign ring_ready = join_haz_ring_ready[stage2_id];
  assign table_ready = room_q || !stage2_aw_q.persistent;

  // join_haz_sync and fork_haz_ready come late in the cycle, so they meet the wide reduction in the last gates
  assign issue_ready = stage2_valid_q && ring_ready && table_ready && !(overlap_hold && join_haz_sync);
  assign haz_issue_valid = issue_ready && fork_haz_ready;
  assign haz_regs_held = overlap_hold && join_haz_sync;

  always_comb begin
    issue_kind = KIND_PLAIN;
    if (stage2_aw_q.persistent) begin
      if (join_haz_sync) begin
        issue_kind = KIND_MIRRORED;
      end else if (join_haz_broken) begin
        issue_kind = KIND_BROKEN;
      end
    end
  end

  assign haz_issue = '{aw: stage2_aw_q, kind: issue_kind, entry: head_q};

  // free list
  assign alloc = haz_issue_valid && stage2_aw_q.persistent;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_list
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_q[i] <= ENTRY_W'(i);
      end else if (join_haz_free_valid && (wr_ptr_q == ENTRY_W'(i))) begin
        list_q[i] <= join_haz_free_entry;
      end
    end
  end

  // The entry at the read pointer is kept in a flop, so the table write needs no 256-input mux. A free that lands
  // in the slot being read is taken straight from the port.
  assign head_after = list_q[entry_next(rd_ptr_q)];
  assign head_next  = (join_haz_free_valid && (free_count_q == COUNT_W'(1))) ? join_haz_free_entry : head_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (alloc) begin
      head_q <= head_next;
    end else if (join_haz_free_valid && (free_count_q == '0)) begin
      head_q <= join_haz_free_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      free_count_q <= COUNT_W'(ENTRIES);
      room_q       <= 1'b1;
    end else begin
      if (alloc) begin
        rd_ptr_q <= entry_next(rd_ptr_q);
      end
      if (join_haz_free_valid) begin
        wr_ptr_q <= entry_next(wr_ptr_q);
      end
      if (alloc != join_haz_free_valid) begin
        free_count_q <= alloc ? free_count_q - 1'b1 : free_count_q + 1'b1;
        room_q       <= !alloc || (free_count_q != COUNT_W'(1));
      end
    end
  end

  // The block and ID of stage 2 are written to the entry at the head of the free list whether or not the write
  // leaves, so only the valid bit waits for the late issue.
  assign alloc_fill = stage2_valid_q && stage2_aw_q.persistent && room_q;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic at_head;
    logic entry_set;
    logic entry_clear;

    assign at_head     = (head_q == ENTRY_W'(i));
    assign entry_set   = alloc && at_head;
    assign entry_clear = join_haz_free_valid && (join_haz_free_entry == ENTRY_W'(i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[i] <= 1'b0;
      end else if (entry_set || entry_clear) begin
        valid_q[i] <= entry_set;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_fill && at_head) begin
        id_q[i]    <= stage2_id;
        block_q[i] <= stage2_block;
      end
    end
  end

endmodule
