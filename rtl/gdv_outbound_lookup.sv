module gdv_outbound_lookup
  import gdv_pkg::*;
  import gdv_outbound_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic         [    NUM_HOSTS-1:0]                      link_lookup_down,
    input  logic                                                  fw_lookup_valid,
    input  fw_req_t                                               fw_lookup_req,
    output logic                                                  lookup_fw_ready,
    input  out_win_cfg_t [    NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] regs_outbound_win_cfg,
    output logic                                                  lookup_issue_valid,
    output fw_issue_t                                             lookup_issue,
    output logic                                                  lookup_issue_drop,
    input  logic                                                  issue_lookup_ready,
    input  logic                                                  merge_lookup_done_valid,
    input  logic         [      FW_ID_W-1:0]                      merge_lookup_done_id,
    input  logic         [      FW_ID_W-1:0]                      merge_lookup_query_id,
    output logic         [OUT_WIN_ALL_W-1:0]                      lookup_merge_query_window,
    output logic                                                  lookup_regs_miss,
    output logic         [    FW_ADDR_W-1:0]                      lookup_regs_miss_addr
);

  localparam int unsigned NUM_OUT_ALL = NUM_HOSTS * NUM_OUT_WINDOWS;
  localparam int unsigned PAGE_W = HOST_ADDR_W - WIN_PAGE_LSB;

  // nothing is accepted in reset
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // window compare on the request as it arrives, lowest index wins
  logic [NUM_OUT_ALL-1:0] window_en;
  logic [    AXI_LEN_W:0] push_last_beat;
  logic                   unused_push_last_beat;
  logic                   push_legal;
  logic [NUM_OUT_ALL-1:0] push_match;

  always_comb begin
    for (int i = 0; i < NUM_OUT_ALL; i++) begin
      window_en[i] = regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].en;
    end
  end

  assign push_last_beat = (AXI_LEN_W + 1)'(fw_lookup_req.addr[WIN_PAGE_LSB-1:BEAT_LSB]) +
      (AXI_LEN_W + 1)'(fw_lookup_req.len);
  assign unused_push_last_beat = ^push_last_beat[WIN_PAGE_LSB-BEAT_LSB-1:0];
  assign push_legal = (fw_lookup_req.burst == AXI_BURST_INCR) &&
      (fw_lookup_req.size == HOST_AXI_SIZE) &&
      (push_last_beat[AXI_LEN_W:WIN_PAGE_LSB-BEAT_LSB] == '0);

  always_comb begin
    for (int i = 0; i < NUM_OUT_ALL; i++) begin
      push_match[i] = window_en[i] && push_legal &&
          (((fw_lookup_req.addr[FW_ADDR_W-1:WIN_PAGE_LSB] ^
             regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].base) &
            ~regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].mask) == '0);
    end
  end

  // request stage, two entries with the oldest always in head_q
  logic                      req_valid;
  logic                      req_push;
  logic                      req_pop;
  logic                      head_valid_q;
  logic                      spare_valid_q;
  fw_req_t                   head_q;
  fw_req_t                   spare_q;
  logic    [NUM_OUT_ALL-1:0] head_match_q;
  logic    [NUM_OUT_ALL-1:0] spare_match_q;
  fw_req_t                   req;

  assign req_push = fw_lookup_valid && lookup_fw_ready;
  assign lookup_fw_ready = active_q && !spare_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      head_valid_q  <= spare_valid_q || req_push || (head_valid_q && !req_pop);
      spare_valid_q <= head_valid_q && !req_pop && (spare_valid_q || req_push);
    end
  end

  // a window disabled while the request waits is dropped from its matches
  always_ff @(posedge clk) begin
    if (!head_valid_q || req_pop) begin
      head_q       <= spare_valid_q ? spare_q : fw_lookup_req;
      head_match_q <= (spare_valid_q ? spare_match_q : push_match) & window_en;
    end else begin
      head_match_q <= head_match_q & window_en;
    end
    if (req_push && head_valid_q && !req_pop) begin
      spare_q       <= fw_lookup_req;
      spare_match_q <= push_match;
    end else begin
      spare_match_q <= spare_match_q & window_en;
    end
  end

  assign req_valid = head_valid_q;
  assign req = head_q;

  // hosts seen down since acceptance. The records take the registered link state, so a new request starts
  // clear and each cycle is folded in one cycle later.
  logic [NUM_HOSTS-1:0] head_down_q;
  logic [NUM_HOSTS-1:0] spare_down_q;
  logic [NUM_HOSTS-1:0] head_down;
  logic [NUM_HOSTS-1:0] spare_down;

  assign head_down  = head_down_q | link_lookup_down;
  assign spare_down = spare_down_q | link_lookup_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_down_q  <= '0;
      spare_down_q <= '0;
    end else begin
      if (!head_valid_q || req_pop) begin
        head_down_q <= spare_valid_q ? spare_down : '0;
      end else begin
        head_down_q <= head_down;
      end
      if (req_push && head_valid_q && !req_pop) begin
        spare_down_q <= '0;
      end else begin
        spare_down_q <= spare_down;
      end
    end
  end

  // size and burst are checked on arrival
  logic unused_req_kind;
  assign unused_req_kind = ^{req.size, req.burst};

  // pick and translate
  logic      [  NUM_OUT_ALL-1:0] match;
  logic      [  NUM_OUT_ALL-1:0] match_first;
  logic      [OUT_WIN_ALL_W-1:0] match_index;
  logic      [       PAGE_W-1:0] match_page;
  logic      [       PAGE_W-1:0] window_mask [NUM_OUT_ALL];
  logic      [       PAGE_W-1:0] window_page [NUM_OUT_ALL];
  logic      [       PAGE_W-1:0] req_page;
  fw_issue_t                     lookup;

  assign match = head_match_q & window_en;
  assign match_first = match & ~(match - 1'b1);
  assign req_page = PAGE_W'(req.addr[FW_ADDR_W-1:WIN_PAGE_LSB]);

  // translation of every window, ahead of the pick
  always_comb begin
    for (int i = 0; i < NUM_OUT_ALL; i++) begin
      window_mask[i] = PAGE_W'(regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].mask);
      window_page[i] = (regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].xlat &
                        ~window_mask[i]) | (req_page & window_mask[i]);
    end
  end

  always_comb begin
    match_index = '0;
    match_page  = '0;
    for (int i = 0; i < NUM_OUT_ALL; i++) begin
      if (match_first[i]) begin
        match_index = match_index | OUT_WIN_ALL_W'(i);
        match_page  = match_page | window_page[i];
      end
    end
  end

  assign lookup.id = req.id;
  assign lookup.hit = (match != '0);
  assign lookup.window = match_index;
  assign lookup.addr = {match_page, req.addr[WIN_PAGE_LSB-1:0]};
  assign lookup.len = req.len;

  // issue stage, with a skid entry so the request stage pops on registered state
  logic                      issue_valid_q;
  fw_issue_t                 issue_q;
  logic      [FW_ADDR_W-1:0] issue_fw_addr_q;
  logic                      skid_valid_q;
  fw_issue_t                 skid_q;
  logic      [FW_ADDR_W-1:0] skid_fw_addr_q;
  logic                      issue_free;
  logic                      issue_fire;
  logic                      issue_blocked;

  assign req_pop = req_valid && !skid_valid_q;
  assign issue_free = !issue_valid_q || issue_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      skid_valid_q  <= 1'b0;
    end else begin
      issue_valid_q <= skid_valid_q || req_pop || (issue_valid_q && !issue_fire);
      skid_valid_q  <= !issue_free && (skid_valid_q || req_pop);
    end
  end

  // down records of the issue stage
  logic [NUM_HOSTS-1:0] issue_down_q;
  logic [NUM_HOSTS-1:0] skid_down_q;
  logic [NUM_HOSTS-1:0] issue_down;
  logic [NUM_HOSTS-1:0] skid_down;

  assign issue_down = issue_down_q | link_lookup_down;
  assign skid_down  = skid_down_q | link_lookup_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_down_q <= '0;
      skid_down_q  <= '0;
    end else begin
      if (issue_free) begin
        issue_down_q <= skid_valid_q ? skid_down : head_down;
      end else begin
        issue_down_q <= issue_down;
      end
      if (req_pop) begin
        skid_down_q <= head_down;
      end else begin
        skid_down_q <= skid_down;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_free) begin
      issue_q         <= skid_valid_q ? skid_q : lookup;
      issue_fw_addr_q <= skid_valid_q ? skid_fw_addr_q : req.addr;
    end
    if (req_pop) begin
      skid_q         <= lookup;
      skid_fw_addr_q <= req.addr;
    end
  end

  // per-id destination table
  logic [OUT_ID_ENTRIES-1:0]                                        entry_valid_q;
  logic [OUT_ID_ENTRIES-1:0][       FW_ID_W-1:0]                    entry_id_q;
  logic [OUT_ID_ENTRIES-1:0][     OUT_KEY_W-1:0]                    entry_key_q;
  logic [OUT_ID_ENTRIES-1:0][OUT_INFLIGHT_W-1:0]                    entry_count_q;
  logic [OUT_INFLIGHT_W-1:0]                                        inflight_q;
  logic [OUT_ID_ENTRIES-1:0]                                        entry_hit;
  logic [OUT_ID_ENTRIES-1:0]                                        entry_free;
  logic [OUT_ID_ENTRIES-1:0]                                        entry_free_first;
  logic [OUT_ID_ENTRIES-1:0]                                        entry_done;
  logic [OUT_ID_ENTRIES-1:0]                                        entry_query;
  logic [OUT_ID_ENTRIES-1:0]                                        entry_inc;
  logic [     OUT_KEY_W-1:0]                                        issue_key;
  logic [OUT_ID_ENTRIES-1:0][  OUT_INFLIGHT-1:0][OUT_WIN_ALL_W-1:0] entry_window_q;
  logic [OUT_ID_ENTRIES-1:0][    OUT_RING_W-1:0]                    entry_wr_q;
  logic [OUT_ID_ENTRIES-1:0][    OUT_RING_W-1:0]                    entry_rd_q;
  logic                                                             key_conflict;

  // one host per id at a time, windows of that host kept in issue order for fault reports
  assign issue_key = {issue_q.hit, issue_q.hit ? HOST_W'(issue_q.window >> OUT_WIN_W) : HOST_W'(0)};

  always_comb begin
    key_conflict = 1'b0;
    for (int e = 0; e < OUT_ID_ENTRIES; e++) begin
      entry_hit[e]   = entry_valid_q[e] && (entry_id_q[e] == issue_q.id);
      entry_free[e]  = !entry_valid_q[e];
      entry_done[e]  = merge_lookup_done_valid && entry_valid_q[e] && (entry_id_q[e] == merge_lookup_done_id);
      entry_query[e] = entry_valid_q[e] && (entry_id_q[e] == merge_lookup_query_id);
      if (entry_hit[e] && (entry_key_q[e] != issue_key)) begin
        key_conflict = 1'b1;
      end
    end
  end

  assign entry_free_first = entry_free & ~(entry_free - 1'b1);

  // a burst waits while its id has bursts in flight to another host
  assign issue_blocked = key_conflict || ((entry_hit == '0) && (entry_free == '0)) ||
      (inflight_q == OUT_INFLIGHT_W'(OUT_INFLIGHT));
  assign lookup_issue_valid = issue_valid_q && !issue_blocked;
  assign lookup_issue = issue_q;
  assign issue_fire = lookup_issue_valid && issue_lookup_ready;
  assign entry_inc = issue_fire ? ((entry_hit != '0) ? entry_hit : entry_free_first) : '0;

  // a hit on a host that was down since acceptance is refused at the port
  logic [HOST_W-1:0] issue_host;

  assign issue_host = HOST_W'(issue_q.window >> OUT_WIN_W);
  assign lookup_issue_drop = issue_q.hit && issue_down[issue_host];

  // both count steps are formed from flops, so the late issue and done only select one.
  logic [OUT_ID_ENTRIES-1:0][OUT_INFLIGHT_W-1:0] entry_count_up;
  logic [OUT_ID_ENTRIES-1:0][OUT_INFLIGHT_W-1:0] entry_count_down;

  always_comb begin
    for (int e = 0; e < OUT_ID_ENTRIES; e++) begin
      entry_count_up[e]   = entry_count_q[e] + 1'b1;
      entry_count_down[e] = entry_count_q[e] - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_id_q    <= '0;
      entry_key_q   <= '0;
      entry_count_q <= '0;
      entry_wr_q    <= '0;
      entry_rd_q    <= '0;
      inflight_q    <= '0;
    end else begin
      for (int e = 0; e < OUT_ID_ENTRIES; e++) begin
        if (entry_inc[e] && !entry_done[e]) begin
          entry_count_q[e] <= entry_count_up[e];
          entry_valid_q[e] <= 1'b1;
        end else if (entry_done[e] && !entry_inc[e]) begin
          entry_count_q[e] <= entry_count_down[e];
          entry_valid_q[e] <= (entry_count_down[e] != '0);
        end
        if (entry_inc[e]) begin
          entry_wr_q[e] <= entry_wr_q[e] + 1'b1;
        end
        if (entry_done[e]) begin
          entry_rd_q[e] <= entry_rd_q[e] + 1'b1;
        end
        if (entry_inc[e] && !entry_valid_q[e]) begin
          entry_id_q[e]  <= issue_q.id;
          entry_key_q[e] <= issue_key;
        end
      end
      inflight_q <= inflight_q + OUT_INFLIGHT_W'(issue_fire) - OUT_INFLIGHT_W'(merge_lookup_done_valid);
    end
  end

  // the free slot under each write pointer takes the issue window in every cycle, and holds it
  // only once the pointer moves. This keeps the late issue off the ring write enables.
  always_ff @(posedge clk) begin
    for (int e = 0; e < OUT_ID_ENTRIES; e++) begin
      if (entry_count_q[e] != OUT_INFLIGHT_W'(OUT_INFLIGHT)) begin
        entry_window_q[e][entry_wr_q[e]] <= issue_q.window;
      end
    end
  end

  always_comb begin
    lookup_merge_query_window = '0;
    for (int e = 0; e < OUT_ID_ENTRIES; e++) begin
      if (entry_query[e]) begin
        lookup_merge_query_window = lookup_merge_query_window | entry_window_q[e][entry_rd_q[e]];
      end
    end
  end

  // a miss is reported once, when it is issued
  assign lookup_regs_miss = issue_fire && !issue_q.hit;
  assign lookup_regs_miss_addr = issue_fw_addr_q;

endmodule
