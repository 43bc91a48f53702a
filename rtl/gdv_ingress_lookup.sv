module gdv_ingress_lookup
  import gdv_pkg::*;
  import gdv_ingress_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             link_served,
    input  logic                             accept_lookup_valid,
    input  host_req_t                        accept_lookup_req,
    input  logic                             accept_lookup_down,
    input  logic                             accept_lookup_stale,
    input  logic          [ NUM_WINDOWS-1:0] accept_lookup_mask,
    output logic                             lookup_accept_ready,
    input  win_cfg_t      [ NUM_WINDOWS-1:0] regs_ingress_win_cfg,
    output logic                             lookup_stream_push,
    output stream_entry_t                    lookup_stream_entry,
    input  logic                             stream_lookup_full,
    input  logic          [STREAM_PTR_W-1:0] stream_lookup_slot,
    output logic                             lookup_wpath_beat_push,
    output wbeat_entry_t                     lookup_wpath_beat_entry,
    input  logic                             wpath_lookup_beat_full,
    output logic                             lookup_wpath_row_push,
    output wrow_entry_t                      lookup_wpath_row_entry,
    input  logic                             wpath_lookup_row_full,
    output logic                             lookup_fault_push,
    output fault_rec_t                       lookup_fault_rec,
    input  logic                             fault_lookup_busy,
    output logic                             lookup_busy_inc,
    output logic          [       WIN_W-1:0] lookup_busy_window,
    output logic                             lookup_busy_two,
    output logic                             ingress_route_rd_alloc_valid,
    output rd_alloc_t                        ingress_route_rd_alloc,
    input  logic                             route_ingress_rd_credit,
    input  logic          [   RD_SLOT_W-1:0] route_ingress_rd_credit_slot,
    output logic                             lookup_drain_idle
);

  localparam int unsigned GRP_SHIFT = $clog2(HREG_GRP_STRIDE);
  localparam int unsigned WORD_BYTES = REG_DATA_W / 8;
  localparam int unsigned PAGE_W = HOST_ADDR_W - WIN_PAGE_LSB;
  localparam int unsigned XLAT_W = MEM_ADDR_W - WIN_PAGE_LSB;
  localparam int unsigned MAX_MEM_LEN = (1 << SEG_BEAT_W) - 1;

  typedef struct packed {
    logic               defined;
    logic               clear;
    seg_op_e            wr_op;
    seg_op_e            rd_op;
    logic [GROUP_W-1:0] group;
  } reg_decode_t;

  // stage 2 register contents
  typedef struct packed {
    host_req_t             req;
    logic                  is_reg;
    logic                  reg_fault;
    logic                  burst_fault;
    reg_decode_t           decode;
    logic                  split;
    logic [SEG_BEAT_W-1:0] first_beats;
    logic [SEG_BEAT_W-1:0] second_beats;
  } lookup_s2_t;

  function automatic logic in_range(input logic [REG_OFFSET_W-1:0] offset, input logic [REG_OFFSET_W-1:0] base,
                                    input logic [REG_OFFSET_W-1:0] bytes);
    logic [REG_OFFSET_W-1:0] rel;
    rel = offset - base;
    return rel < bytes;
  endfunction

  function automatic reg_decode_t reg_decode(input logic [REG_OFFSET_W-1:0] offset);
    reg_decode_t                    decode;
    logic        [REG_OFFSET_W-1:0] grp_rel;
    logic        [REG_OFFSET_W-1:0] grp_reg;
    logic                           grp_hit;
    logic                           sync_hit;
    logic                           db_set_hit;
    logic                           spad_hit;
    logic                           head_hit;
    logic                           msix_hit;

    decode = '0;
    decode.wr_op = SEG_REG_WRITE;
    decode.rd_op = SEG_REG_READ;

    grp_rel = offset - HREG_GRP_BASE;
    grp_reg = grp_rel & REG_OFFSET_W'(HREG_GRP_STRIDE - 1);
    grp_hit = in_range(offset, HREG_GRP_BASE, REG_OFFSET_W'(NUM_GROUPS * HREG_GRP_STRIDE)) && (grp_reg <= HREG_GRP_SEQ);
    sync_hit = in_range(offset, HREG_FLUSH_SYNC, REG_OFFSET_W'(NUM_GROUPS * WORD_BYTES));

    // single registers
    case (offset)
      HREG_ID, HREG_HOST_INFO, HREG_FLUSH_REQ, HREG_MEM_ERR, HREG_DB, HREG_DB_CLR, HREG_DB_MASK,
          HREG_DB_MASK_SET, HREG_DB_MASK_CLR, HREG_FAULT_POP, HREG_FAULT_COUNT, HREG_FAULT_OVF,
          HREG_MSIX_PBA: begin
        decode.defined = 1'b1;
      end
      default: begin
        decode.defined = 1'b0;
      end
    endcase

    // arrays
    db_set_hit = in_range(offset, HREG_DB_SET, REG_OFFSET_W'(NUM_HOSTS * WORD_BYTES));
    spad_hit   = in_range(offset, HREG_SPAD, REG_OFFSET_W'(NUM_SCRATCHPADS * WORD_BYTES));
    head_hit   = in_range(offset, HREG_FAULT_HEAD, REG_OFFSET_W'(4 * WORD_BYTES));
    msix_hit   = in_range(offset, HREG_MSIX_TABLE, REG_OFFSET_W'(NUM_VECTORS * HREG_MSIX_STRIDE));
    if (db_set_hit || spad_hit || head_hit || msix_hit || grp_hit || sync_hit) begin
      decode.defined = 1'b1;
    end

    // ops that leave the register path
    if (offset == HREG_FLUSH_REQ) begin
      decode.wr_op = SEG_FLUSH;
    end
    if (sync_hit) begin
      decode.rd_op = SEG_SYNC;
      decode.group = GROUP_W'(offset[REG_OFFSET_W-1:2]);
    end
    if (grp_hit) begin
      decode.group = GROUP_W'(grp_rel >> GRP_SHIFT);
      if (grp_reg <= HREG_GRP_ERR) begin
        decode.wr_op = SEG_GRP_WRITE;
      end
      decode.clear = (grp_reg == HREG_GRP_ERR);
    end
    return decode;
  endfunction

  logic                                      valid_s2_q;
  lookup_s2_t                                info_s2_q;
  logic                                      down_s2_q;
  logic                                      stale_s2_q;
  logic          [          NUM_WINDOWS-1:0] match_s2_q;
  logic          [            RD_SLOT_W-1:0] rd_slot_q;
  logic                                      rd_alloc_valid_q;
  rd_alloc_t                                 rd_alloc_q;

  host_req_t                                 req_s1;
  logic                                      load_s2;
  logic                                      free_s2;
  logic                                      fire_s2;
  lookup_s2_t                                result_s1;
  logic          [          NUM_WINDOWS-1:0] match_s1;
  logic                                      cross_s1;
  logic          [WIN_PAGE_LSB-BEAT_LSB-1:0] page_left_s1;
  logic          [           BEAT_POS_W-1:0] end_s1;
  logic          [          NUM_WINDOWS-1:0] enable_s2;
  logic          [          NUM_WINDOWS-1:0] live_s2;
  logic          [          NUM_WINDOWS-1:0] onehot_s2;
  logic          [                WIN_W-1:0] window_s2;
  win_cfg_t                                  cfg_s2;
  logic                                      hit_s2;
  logic                                      perm_fault_s2;
  fault_cause_e                              cause_s2;
  logic                                      stale_s2;
  logic                                      refused_s2;
  logic                                      drop_s2;
  logic          [               XLAT_W-1:0] page_s2;
  logic          [           MEM_ADDR_W-1:0] mem_addr_s2;
  stream_entry_t                             entry_s2;
  wkind_e                                    kind_s2;

  // stage 1: compare every window on the held request
  assign req_s1 = accept_lookup_req;
  assign lookup_accept_ready = free_s2;

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_match
    logic [PAGE_W-1:0] diff;
    assign diff = (req_s1.addr[HOST_ADDR_W-1:WIN_PAGE_LSB] ^ regs_ingress_win_cfg[w].base) &
        ~regs_ingress_win_cfg[w].mask;
    assign match_s1[w] = regs_ingress_win_cfg[w].en && (regs_ingress_win_cfg[w].bar == req_s1.user) && (diff == '0);
  end

  // the last beat leaves the 4 KiB page when len exceeds the beats left in it
  assign page_left_s1 = ~req_s1.addr[WIN_PAGE_LSB-1:BEAT_LSB];
  assign cross_s1 = (req_s1.len > AXI_LEN_W'(page_left_s1));
  assign end_s1 = BEAT_POS_W'(req_s1.addr[BLOCK_LSB-1:BEAT_LSB]) + BEAT_POS_W'(req_s1.len[SEG_BEAT_W-1:0]);

  always_comb begin
    result_s1 = '0;
    result_s1.req = req_s1;
    result_s1.is_reg = (req_s1.user == REG_BAR);
    result_s1.decode = reg_decode(req_s1.addr[REG_OFFSET_W-1:0]);

    result_s1.reg_fault = (req_s1.len != '0) || (req_s1.burst != AXI_BURST_INCR) ||
        (req_s1.size != HOST_AXI_SIZE) || (req_s1.addr[1:0] != '0) || !result_s1.decode.defined;
    result_s1.burst_fault = (req_s1.burst != AXI_BURST_INCR) || (req_s1.size != HOST_AXI_SIZE) ||
        (req_s1.len > AXI_LEN_W'(MAX_MEM_LEN)) || cross_s1;

    // split at the 256-byte boundary
    result_s1.split = end_s1[BEAT_POS_W-1];
    result_s1.first_beats = result_s1.split ? ~req_s1.addr[BLOCK_LSB-1:BEAT_LSB] : req_s1.len[SEG_BEAT_W-1:0];
    result_s1.second_beats = end_s1[SEG_BEAT_W-1:0];
  end

  // stage 2: lowest live match, translate, classify
  assign fire_s2 = valid_s2_q && !stream_lookup_full && !fault_lookup_busy &&
      (!info_s2_q.req.write || (!wpath_lookup_beat_full && !wpath_lookup_row_full));
  assign free_s2 = !valid_s2_q || fire_s2;
  assign lookup_drain_idle = !valid_s2_q;
  assign load_s2 = accept_lookup_valid && free_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      down_s2_q  <= 1'b0;
      stale_s2_q <= 1'b0;
      match_s2_q <= '0;
    end else if (load_s2) begin
      valid_s2_q <= 1'b1;
      down_s2_q  <= accept_lookup_down;
      stale_s2_q <= accept_lookup_stale;
      match_s2_q <= match_s1 & accept_lookup_mask;
    end else begin
      valid_s2_q <= valid_s2_q && !fire_s2;
      stale_s2_q <= stale_s2_q || !link_served;
      match_s2_q <= match_s2_q & enable_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s2) begin
      info_s2_q <= result_s1;
    end
  end

  // a window disabled while the request waits here stays a miss
  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_enable
    assign enable_s2[w] = regs_ingress_win_cfg[w].en;
  end

  assign live_s2   = match_s2_q & enable_s2;
  assign onehot_s2 = live_s2 & ~(live_s2 - 1'b1);
  assign hit_s2    = (live_s2 != '0);

  always_comb begin
    window_s2 = '0;
    cfg_s2    = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (onehot_s2[w]) begin
        window_s2 = window_s2 | WIN_W'(w);
        cfg_s2    = cfg_s2 | regs_ingress_win_cfg[w];
      end
    end
  end

  assign perm_fault_s2 = info_s2_q.req.write ? !cfg_s2.wr : !cfg_s2.rd;
  assign page_s2 = (cfg_s2.xlat & ~cfg_s2.mask[MEM_ADDR_W-1:WIN_PAGE_LSB]) |
      (info_s2_q.req.addr[MEM_ADDR_W-1:WIN_PAGE_LSB] & cfg_s2.mask[MEM_ADDR_W-1:WIN_PAGE_LSB]);
  assign mem_addr_s2 = {page_s2, info_s2_q.req.addr[WIN_PAGE_LSB-1:BEAT_LSB], BEAT_LSB'(0)};

  always_comb begin
    if (info_s2_q.is_reg) begin
      cause_s2 = info_s2_q.reg_fault ? FAULT_REG : FAULT_NONE;
    end else if (info_s2_q.burst_fault) begin
      cause_s2 = FAULT_BURST;
    end else if (!hit_s2) begin
      cause_s2 = FAULT_MISS;
    end else if (perm_fault_s2) begin
      cause_s2 = FAULT_PERM;
    end else begin
      cause_s2 = FAULT_NONE;
    end
  end

  // work accepted before a fall goes on into the stream as stale. A register write among it is dropped here,
  // because its beat comes after the fall and is cut.
  assign stale_s2 = stale_s2_q || !link_served;
  assign refused_s2 = (cause_s2 != FAULT_NONE);
  assign drop_s2 = refused_s2 || down_s2_q || (stale_s2 && info_s2_q.is_reg && info_s2_q.req.write);

  always_comb begin
    if (drop_s2 || stale_s2) begin
      kind_s2 = WKIND_DROP;
    end else if (info_s2_q.is_reg) begin
      kind_s2 = WKIND_REG;
    end else begin
      kind_s2 = WKIND_MEM;
    end
  end

  // stream entry
  always_comb begin
    entry_s2             = '0;
    entry_s2.seg.rd_slot = info_s2_q.req.write ? '0 : rd_slot_q;
    entry_s2.seg.stale   = stale_s2;
    if (info_s2_q.is_reg) begin
      entry_s2.seg.op = info_s2_q.req.write ? info_s2_q.decode.wr_op : info_s2_q.decode.rd_op;
      entry_s2.seg.last = 1'b1;
      entry_s2.seg.group = info_s2_q.decode.group;
      entry_s2.seg.reg_offset = info_s2_q.req.addr[REG_OFFSET_W-1:0];
      entry_s2.need_beat = info_s2_q.req.write;
    end else begin
      entry_s2.seg.op         = info_s2_q.req.write ? SEG_WRITE : SEG_READ;
      entry_s2.seg.last       = !info_s2_q.split;
      entry_s2.seg.addr       = mem_addr_s2;
      entry_s2.seg.beats      = info_s2_q.first_beats;
      entry_s2.seg.window     = window_s2;
      entry_s2.seg.group      = cfg_s2.group;
      entry_s2.seg.persistent = cfg_s2.persistent;
      entry_s2.split          = info_s2_q.split;
      entry_s2.second_beats   = info_s2_q.second_beats;
    end
  end

  assign lookup_stream_push            = fire_s2 && !drop_s2;
  assign lookup_stream_entry           = entry_s2;

  assign lookup_wpath_beat_push        = fire_s2 && info_s2_q.req.write;
  assign lookup_wpath_beat_entry.kind  = kind_s2;
  assign lookup_wpath_beat_entry.req   = info_s2_q.req;
  assign lookup_wpath_beat_entry.slot  = stream_lookup_slot;
  assign lookup_wpath_beat_entry.clear = info_s2_q.decode.clear;
  assign lookup_wpath_beat_entry.group = info_s2_q.decode.group;

  // a stale write keeps its row, which is padded out as a drop
  assign lookup_wpath_row_push         = fire_s2 && info_s2_q.req.write && !info_s2_q.is_reg && !drop_s2;
  assign lookup_wpath_row_entry.first  = info_s2_q.req.addr[BLOCK_LSB-1:BEAT_LSB];
  assign lookup_wpath_row_entry.len    = info_s2_q.req.len[SEG_BEAT_W-1:0];
  assign lookup_wpath_row_entry.stale  = stale_s2;

  assign lookup_fault_push             = fire_s2 && refused_s2 && !down_s2_q && !stale_s2;
  assign lookup_fault_rec              = fault_record(info_s2_q.req, cause_s2);

  assign lookup_busy_inc               = fire_s2 && !drop_s2 && !info_s2_q.is_reg;
  assign lookup_busy_window            = window_s2;
  assign lookup_busy_two               = info_s2_q.split;

  logic [RD_SLOTS-1:0] free_slot_q;
  logic [RD_SLOTS-1:0] free_after;
  logic [RD_SLOT_W-1:0] free_pick;
  logic rd_slot_valid_q;
  logic rd_slot_take;
  logic rd_slot_load;

  // next free read order slot after the last one handed out, in ring order while slots come back
  // in order
  assign rd_slot_take = fire_s2 && !info_s2_q.req.write;
  assign rd_slot_load = (rd_slot_take || !rd_slot_valid_q) && (free_slot_q != '0);
  assign free_after   = free_slot_q & (({RD_SLOTS{1'b1}} << rd_slot_q) << 1);
  assign free_pick    = (free_after != '0) ? lowest_index(free_after) : lowest_index(free_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slot_q <= '1;
    end else if (route_ingress_rd_credit || rd_slot_load) begin
      if (route_ingress_rd_credit) begin
        free_slot_q[route_ingress_rd_credit_slot] <= 1'b1;
      end
      if (rd_slot_load) begin
        free_slot_q[free_pick] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_slot_q <= RD_SLOT_W'(RD_SLOTS - 1);
    end else if (rd_slot_load) begin
      rd_slot_q <= free_pick;
    end
  end

  // the staged slot is refilled a cycle after a credit, well before that credit's AR gets here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_slot_valid_q <= 1'b0;
    end else if (rd_slot_load || rd_slot_take) begin
      rd_slot_valid_q <= rd_slot_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_alloc_valid_q <= 1'b0;
    end else begin
      rd_alloc_valid_q <= fire_s2 && !info_s2_q.req.write;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_s2 && !info_s2_q.req.write) begin
      rd_alloc_q.slot  <= rd_slot_q;
      rd_alloc_q.id    <= info_s2_q.req.id;
      rd_alloc_q.len   <= info_s2_q.req.len;
      rd_alloc_q.fault <= drop_s2 || stale_s2;
    end
  end

  assign ingress_route_rd_alloc_valid = rd_alloc_valid_q;
  assign ingress_route_rd_alloc       = rd_alloc_q;

endmodule
