module gdv_outbound_lookup
  import gdv_pkg::*;
  import gdv_outbound_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  fw_lookup_valid,
    input  fw_req_t                                               fw_lookup_req,
    output logic                                                  lookup_fw_ready,
    input  out_win_cfg_t [    NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] regs_outbound_win_cfg,
    output logic                                                  lookup_issue_valid,
    output fw_issue_t                                             lookup_issue,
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

  // request stage
  logic    req_valid;
  logic    req_empty;
  logic    req_full;
  logic    req_pop;
  fw_req_t req;

  logic unused_req_afull;
  logic [$clog2(2 + 1)-1:0] unused_req_count;

  gdv_fifo #(
      .WIDTH     ($bits(fw_req_t)),
      .DEPTH     (2),
      .AFULL_FREE(1)
  ) u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (fw_lookup_valid && lookup_fw_ready),
      .push_data(fw_lookup_req),
      .pop      (req_pop),
      .head_data(req),
      .empty    (req_empty),
      .full     (req_full),
      .afull    (unused_req_afull),
      .count    (unused_req_count)
  );

  assign req_valid = !req_empty;
  assign lookup_fw_ready = active_q && !req_full;

  // window compare, lowest index wins
  logic      [  NUM_OUT_ALL-1:0] match;
  logic      [  NUM_OUT_ALL-1:0] match_first;
  logic                          legal;
  logic      [      AXI_LEN_W:0] last_beat;
  logic                          unused_last_beat;
  logic      [OUT_WIN_ALL_W-1:0] match_index;
  logic      [       PAGE_W-1:0] match_xlat;
  logic      [       PAGE_W-1:0] match_mask;
  logic      [       PAGE_W-1:0] req_page;
  fw_issue_t                     lookup;

  assign last_beat = (AXI_LEN_W + 1)'(req.addr[WIN_PAGE_LSB-1:BEAT_LSB]) + (AXI_LEN_W + 1)'(req.len);
  assign unused_last_beat = ^last_beat[WIN_PAGE_LSB-BEAT_LSB-1:0];
  assign legal = (req.burst == AXI_BURST_INCR) && (req.size == HOST_AXI_SIZE) &&
      (last_beat[AXI_LEN_W:WIN_PAGE_LSB-BEAT_LSB] == '0);

  always_comb begin
    for (int i = 0; i < NUM_OUT_ALL; i++) begin
      match[i] = regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].en && legal &&
          (((req.addr[FW_ADDR_W-1:WIN_PAGE_LSB] ^
             regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].base) &
            ~regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].mask) == '0);
    end
  end

  assign match_first = match & ~(match - 1'b1);
  assign req_page = PAGE_W'(req.addr[FW_ADDR_W-1:WIN_PAGE_LSB]);

  always_comb begin
    match_index = '0;
    match_xlat  = '0;
    match_mask  = '0;
    for (int i = 0; i < NUM_OUT_ALL; i++) begin
      if (match_first[i]) begin
        match_index = match_index | OUT_WIN_ALL_W'(i);
        match_xlat = match_xlat | regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].xlat;
        match_mask  = match_mask |
            PAGE_W'(regs_outbound_win_cfg[i/NUM_OUT_WINDOWS][i%NUM_OUT_WINDOWS].mask);
      end
    end
  end

  assign lookup.id = req.id;
  assign lookup.hit = (match != '0);
  assign lookup.window = match_index;
  assign lookup.addr = {
    (match_xlat & ~match_mask) | (req_page & match_mask), req.addr[WIN_PAGE_LSB-1:0]
  };
  assign lookup.len = req.len;

  // issue stage
  logic      issue_valid_q;
  fw_issue_t issue_q;
  logic      issue_fire;
  logic      issue_blocked;

  assign req_pop = req_valid && (!issue_valid_q || issue_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (req_pop) begin
      issue_valid_q <= 1'b1;
    end else if (issue_fire) begin
      issue_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      issue_q <= lookup;
    end
  end

  logic [FW_ADDR_W-1:0] issue_fw_addr_q;

  always_ff @(posedge clk) begin
    if (req_pop) begin
      issue_fw_addr_q <= req.addr;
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
      entry_hit[e] = entry_valid_q[e] && (entry_id_q[e] == issue_q.id);
      entry_free[e] = !entry_valid_q[e];
      entry_done[e]  = merge_lookup_done_valid && entry_valid_q[e] &&
          (entry_id_q[e] == merge_lookup_done_id);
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
        logic [OUT_INFLIGHT_W-1:0] count_next;
        count_next = entry_count_q[e] + OUT_INFLIGHT_W'(entry_inc[e]) -
            OUT_INFLIGHT_W'(entry_done[e]);
        entry_count_q[e] <= count_next;
        entry_valid_q[e] <= (count_next != '0);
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
      inflight_q <= inflight_q + OUT_INFLIGHT_W'(issue_fire) -
          OUT_INFLIGHT_W'(merge_lookup_done_valid);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < OUT_ID_ENTRIES; e++) begin
      if (entry_inc[e]) begin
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
