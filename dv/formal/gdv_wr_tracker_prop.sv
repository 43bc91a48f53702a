`include "gdv_prop_defs.svh"

module gdv_wr_tracker_prop
  import gdv_pkg::*;
  import gdv_tracker_pkg::*;
#(
    // a due read trails at most a clean stage-2 read and each other host once
    parameter int unsigned READ_BOUND = NUM_HOSTS + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_HOSTS-1:0] ingress_tracker_seg_valid,
    input seg_t [NUM_HOSTS-1:0] ingress_tracker_seg,
    input logic [NUM_HOSTS-1:0] tracker_ingress_seg_ready,
    input logic tracker_sched_aw_valid,
    input aw_seg_t tracker_sched_aw,
    input logic tracker_sched_ar_valid,
    input ar_seg_t tracker_sched_ar,
    input logic sched_tracker_drop_valid,
    input logic [WR_TRK_W-1:0] sched_tracker_drop_tracker,
    input logic [NUM_HOSTS-1:0] tracker_sched_drop_retire,
    input logic route_tracker_b_valid,
    input mem_b_t route_tracker_b,
    input logic tracker_route_rd_alloc_valid,
    input rd_trk_alloc_t tracker_route_rd_alloc,
    input logic [NUM_HOSTS-1:0] route_tracker_rd_free_valid,
    input logic [NUM_HOSTS-1:0][RD_TRK_W-1:0] route_tracker_rd_free_tracker,
    input logic [NUM_HOSTS-1:0] tracker_ingress_win_dec_valid,
    input logic [NUM_HOSTS-1:0][WIN_W-1:0] tracker_ingress_win_dec_window,
    input logic tracker_flush_op_valid,
    input flush_op_t tracker_flush_op,
    input logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy,
    input logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err,
    input logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0] tracker_flush_grp_err_set,
    input logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0] flush_tracker_epoch_free,
    input logic [NUM_HOSTS-1:0][WR_SEQ_W-1:0] tracker_regs_retire_seq,
    input logic valid_s2_q,
    input logic [HOST_W-1:0] host_s2_q,
    input seg_t seg_s2_q,
    input logic [NUM_HOSTS-1:0] retire_drop,
    input logic [NUM_HOSTS-1:0][WR_TRK_W-1:0] retire_index,
    input wr_state_t [NUM_HOSTS-1:0] retire_state,
    input logic [NUM_HOSTS-1:0] sched_tracker_ar_afull,
    input logic tracker_regs_op_valid,
    input reg_op_t tracker_regs_op,
    input logic hit_s2_q,
    input logic [NUM_HOSTS-1:0][WR_SEQ_W-1:0] alloc_seq_q,
    input logic tracker_drain_idle,
    input logic [NUM_HOSTS-1:0][$clog2(NUM_WR_TRACKERS + 1)-1:0] host_trackers
);

  localparam int unsigned FIFO_COUNT_W = $clog2(WR_CAP + 1);
  localparam int unsigned PENDING_W = $clog2(NUM_EPOCHS + 1);
  localparam int unsigned POOL_COUNT_W = $clog2(NUM_WR_TRACKERS + 1);
  localparam int unsigned STATE_W = $bits(wr_state_t);
  localparam int unsigned LINE_STATE_W = LINE_HASH_W + LINE_BANKS;
  localparam int unsigned SHADOW_STATE_W = STATE_W - LINE_STATE_W;
  localparam int unsigned HELD_COUNT_W = $clog2(HELD_READ_DEPTH + 1);
  localparam int unsigned LANE_W = BLOCK_LSB - BEAT_LSB;
  localparam int unsigned READ_WAIT_W = 3;

  typedef struct packed {
    logic [WR_TRK_W-1:0] tracker;
    logic [GROUP_W-1:0]  group;
    logic [EPOCH_W-1:0]  epoch;
    logic                persistent;
    logic [WIN_W-1:0]    window;
    logic                dropped;
  } shadow_write_t;

  // tracker state fields other than the line counters
  function automatic logic [SHADOW_STATE_W-1:0] shadow_state(input shadow_write_t write);
    return {write.group, write.epoch, write.persistent, write.window};
  endfunction

`ifdef FORMAL
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_first_q <= 1'b0;
  end

  always_comb assume (rst_n == !formal_first_q);
`endif

  // segment accepted last cycle, now in stage 2
  logic accept_valid_q;
  logic [HOST_W-1:0] accept_host_q;
  seg_t accept_seg_q;
  logic [HOST_W-1:0] accept_host;

  // per-host write order and epochs
  shadow_write_t [NUM_HOSTS-1:0][WR_CAP-1:0] fifo_q;
  logic [NUM_HOSTS-1:0][FIFO_COUNT_W-1:0] count_q;
  logic [NUM_HOSTS-1:0][FIFO_COUNT_W-1:0] issued_q;
  logic [NUM_HOSTS-1:0][FIFO_COUNT_W-1:0] drops_owed_q;
  logic [NUM_HOSTS-1:0][WR_SEQ_W-1:0] retired_q;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][EPOCH_W-1:0] current_q;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][PENDING_W-1:0] pending_q;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0][EPOCH_COUNT_W-1:0] epoch_count_q;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] epoch_err_q;
  logic [NUM_HOSTS-1:0] win_dec_expect_q;
  logic [NUM_HOSTS-1:0][WIN_W-1:0] win_dec_window_q;
  logic [NUM_HOSTS-1:0] drop_retire_expect_q;

  logic [NUM_HOSTS-1:0] push;
  logic [NUM_HOSTS-1:0] pop_b;
  logic [NUM_HOSTS-1:0] pop;
  logic [NUM_HOSTS-1:0] fail;
  logic [NUM_HOSTS-1:0] drop_hit;
  logic [NUM_HOSTS-1:0] issue;
  shadow_write_t [NUM_HOSTS-1:0] head;
  shadow_write_t new_write;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0] close;
  logic [POOL_COUNT_W-1:0] live_total;
  logic [NUM_HOSTS-1:0][POOL_COUNT_W-1:0] count_ahead;

  // read trackers, for the free constraint only
  logic [NUM_RD_TRACKERS-1:0] rd_live_q;
  logic [NUM_RD_TRACKERS-1:0] rd_issued_q;
  logic [NUM_RD_TRACKERS-1:0][HOST_W-1:0] rd_host_q;

  // scheduler choices
  // A testbench shows no AW issue, so in simulation a B also stands for the issue of its write.
`ifdef FORMAL
  localparam bit ISSUE_ON_B = 1'b0;
  (* anyseq *) logic [NUM_HOSTS-1:0] env_issue;
`else
  localparam bit ISSUE_ON_B = 1'b1;
  logic [NUM_HOSTS-1:0] env_issue;
  assign env_issue = '0;
`endif

  // stage 2 mirror
  always_comb begin
    accept_host = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (tracker_ingress_seg_ready[h]) begin
        accept_host = HOST_W'(h);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_valid_q <= 1'b0;
      accept_host_q  <= '0;
      accept_seg_q   <= '0;
    end else begin
      accept_valid_q <= (tracker_ingress_seg_ready != '0);
      accept_host_q  <= accept_host;
      accept_seg_q   <= ingress_tracker_seg[accept_host];
    end
  end

  assign new_write.tracker = tracker_sched_aw.tracker;
  assign new_write.group = accept_seg_q.group;
  assign new_write.epoch = current_q[tracker_sched_aw.host][accept_seg_q.group];
  assign new_write.persistent = tracker_sched_aw.persistent;
  assign new_write.window = accept_seg_q.window;
  assign new_write.dropped = 1'b0;

  always_comb begin
    live_total = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      live_total = live_total + POOL_COUNT_W'(count_q[h]);
    end
  end

  // ingress stream contract
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_stream
    logic hold_q;
    seg_t hold_seg_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q     <= 1'b0;
        hold_seg_q <= '0;
      end else begin
        hold_q     <= ingress_tracker_seg_valid[h] && !tracker_ingress_seg_ready[h];
        hold_seg_q <= ingress_tracker_seg[h];
      end
    end

    `GDV_ASSUME(seg_held,
                !hold_q || (ingress_tracker_seg_valid[h] && (ingress_tracker_seg[h] == hold_seg_q)))
    `GDV_ASSUME(seg_op_known,
                !ingress_tracker_seg_valid[h] || (ingress_tracker_seg[h].op <= SEG_REG_READ))
    `GDV_ASSUME(seg_in_block,
                !ingress_tracker_seg_valid[h]
                || ({1'b0, ingress_tracker_seg[h].addr[BLOCK_LSB-1:BEAT_LSB]}
                    + {1'b0, ingress_tracker_seg[h].beats} < 4'd8))
  end

  // read tracker frees come only for trackers whose ar has issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_live_q   <= '0;
      rd_issued_q <= '0;
      rd_host_q   <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (route_tracker_rd_free_valid[h]) begin
          rd_live_q[route_tracker_rd_free_tracker[h]]   <= 1'b0;
          rd_issued_q[route_tracker_rd_free_tracker[h]] <= 1'b0;
        end
      end
      if (tracker_sched_ar_valid) begin
        rd_issued_q[tracker_sched_ar.tracker] <= 1'b1;
      end
      if (tracker_route_rd_alloc_valid) begin
        rd_live_q[tracker_route_rd_alloc.tracker] <= 1'b1;
        rd_host_q[tracker_route_rd_alloc.tracker] <= tracker_route_rd_alloc.host;
      end
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_rd_free
    `GDV_ASSUME(rd_free_issued,
                !route_tracker_rd_free_valid[h]
                || (rd_issued_q[route_tracker_rd_free_tracker[h]]
                    && (rd_host_q[route_tracker_rd_free_tracker[h]] == HOST_W'(h))))
  end

  // a drop names the next segment of some host in aw queue order
  `GDV_ASSUME(drop_in_order, !sched_tracker_drop_valid || (drop_hit != '0))

  // stage 2 carries the accepted segment
  `GDV_PROVE(accept_one,
             ((tracker_ingress_seg_ready & (tracker_ingress_seg_ready - 1'b1)) == '0)
             && ((tracker_ingress_seg_ready & ~ingress_tracker_seg_valid) == '0))
  `GDV_PROVE(aw_from_stage,
             tracker_sched_aw_valid == (accept_valid_q && (accept_seg_q.op == SEG_WRITE)))
  `GDV_PROVE(
      aw_fields,
      !tracker_sched_aw_valid || ((tracker_sched_aw.host == accept_host_q) && (tracker_sched_aw.persistent == accept_seg_q.persistent)))
  `GDV_PROVE(
      flush_op_from_stage,
      tracker_flush_op_valid == (accept_valid_q && (accept_seg_q.op inside {SEG_FLUSH, SEG_SYNC, SEG_GRP_WRITE})))
  `GDV_PROVE(
      flush_op_fields,
      !tracker_flush_op_valid || ((tracker_flush_op.host == accept_host_q) && (tracker_flush_op.group == accept_seg_q.group) && (tracker_flush_op.op == accept_seg_q.op)))

  `GDV_PROVE(regs_op_from_stage,
             tracker_regs_op_valid == (accept_valid_q && (accept_seg_q.op inside {SEG_REG_WRITE, SEG_REG_READ})))
  `GDV_PROVE(regs_op_fields,
             !tracker_regs_op_valid || ((tracker_regs_op.host == accept_host_q)
             && (tracker_regs_op.write == (accept_seg_q.op == SEG_REG_WRITE))
             && (tracker_regs_op.offset == accept_seg_q.reg_offset) && (tracker_regs_op.wdata == accept_seg_q.reg_wdata)
             && (tracker_regs_op.rd_slot == accept_seg_q.rd_slot)
             && (tracker_regs_op.barrier == retired_q[accept_host_q] + WR_SEQ_W'(count_q[accept_host_q]))))

  // reads leave on ar exactly once, a held read only after every earlier write of its host
  function automatic logic [SEG_ROW_W-1:0] row_span(input seg_t seg);
    logic [LANE_W:0] first;
    logic [LANE_W:0] last;
    first = {1'b0, seg.addr[BLOCK_LSB-1:BEAT_LSB]};
    last  = first + (LANE_W + 1)'(seg.beats);
    return SEG_ROW_W'((last >> (ROW_LSB - BEAT_LSB)) - (first >> (ROW_LSB - BEAT_LSB)));
  endfunction

  typedef struct packed {
    ar_seg_t                 ar;
    logic [FIFO_COUNT_W-1:0] ahead;
  } shadow_read_t;

  localparam int unsigned HELD_PTR_W = $clog2(HELD_READ_DEPTH);

  // held reads of each host in a ring, each with the writes of its host still ahead of it
  shadow_read_t [NUM_HOSTS-1:0][HELD_READ_DEPTH-1:0] held_q;
  logic [NUM_HOSTS-1:0][HELD_READ_DEPTH-1:0] held_valid_q;
  logic [NUM_HOSTS-1:0][HELD_PTR_W-1:0] held_head_q;
  logic [NUM_HOSTS-1:0][HELD_COUNT_W-1:0] held_count_q;
  logic [NUM_HOSTS-1:0][READ_WAIT_W-1:0] release_wait_q;
  logic read_alloc;
  logic read_clean;
  logic read_release;
  ar_seg_t read_ar;

  assign read_alloc = accept_valid_q && (accept_seg_q.op == SEG_READ);
  assign read_clean = read_alloc && !hit_s2_q;
  assign read_release = tracker_sched_ar_valid && !read_clean;
  assign read_ar.host = accept_host_q;
  assign read_ar.addr = {accept_seg_q.addr[MEM_ADDR_W-1:ROW_LSB], ROW_LSB'(0)};
  assign read_ar.rows = row_span(accept_seg_q);
  assign read_ar.tracker = tracker_route_rd_alloc.tracker;

  `GDV_PROVE(read_alloc_from_stage,
             (tracker_route_rd_alloc_valid == read_alloc)
             && (!read_alloc || ((tracker_route_rd_alloc.host == accept_host_q)
             && (tracker_route_rd_alloc.slot == accept_seg_q.rd_slot)
             && (tracker_route_rd_alloc.first_beat == accept_seg_q.addr[BLOCK_LSB-1:BEAT_LSB])
             && (tracker_route_rd_alloc.beats == accept_seg_q.beats) && (tracker_route_rd_alloc.seg_last == accept_seg_q.last)
             && (tracker_route_rd_alloc.window == accept_seg_q.window))))
  `GDV_PROVE(read_alloc_unowned, !read_alloc || !rd_live_q[tracker_route_rd_alloc.tracker])
  `GDV_PROVE(read_clean_issue, !read_clean || (tracker_sched_ar_valid && (tracker_sched_ar == read_ar)))

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_held
    logic held_push;
    logic held_pop;
    logic release_due;
    logic [HELD_PTR_W-1:0] held_tail;
    shadow_read_t held_head;

    assign held_push = read_alloc && hit_s2_q && (accept_host_q == HOST_W'(h));
    assign held_pop = read_release && (tracker_sched_ar.host == HOST_W'(h));
    assign held_tail = held_head_q[h] + HELD_PTR_W'(held_count_q[h]);
    assign held_head = held_q[h][held_head_q[h]];

    // the oldest held read is due once its writes have retired and no ar queue is nearly full
    assign release_due = (held_count_q[h] != '0) && (held_head.ahead == '0) && (sched_tracker_ar_afull == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[h]         <= '0;
        held_valid_q[h]   <= '0;
        held_head_q[h]    <= '0;
        held_count_q[h]   <= '0;
        release_wait_q[h] <= '0;
      end else begin
        for (int unsigned k = 0; k < HELD_READ_DEPTH; k++) begin
          if (held_valid_q[h][k] && pop[h] && (held_q[h][k].ahead != '0)) begin
            held_q[h][k].ahead <= held_q[h][k].ahead - 1'b1;
          end
        end
        if (held_pop) begin
          held_valid_q[h][held_head_q[h]] <= 1'b0;
          held_head_q[h]                  <= held_head_q[h] + 1'b1;
        end
        if (held_push) begin
          held_valid_q[h][held_tail] <= 1'b1;
          held_q[h][held_tail].ar    <= read_ar;
          held_q[h][held_tail].ahead <= count_q[h] - FIFO_COUNT_W'(pop[h]);
        end
        held_count_q[h]   <= held_count_q[h] + HELD_COUNT_W'(held_push) - HELD_COUNT_W'(held_pop);
        release_wait_q[h] <= (release_due && !held_pop) ? release_wait_q[h] + 1'b1 : '0;
      end
    end

    `GDV_PROVE(held_room,
               !held_push || ((held_count_q[h] - HELD_COUNT_W'(held_pop)) < HELD_COUNT_W'(HELD_READ_DEPTH)))
    `GDV_PROVE(held_release,
               !held_pop || ((held_count_q[h] != '0) && (tracker_sched_ar == held_head.ar) && (held_head.ahead == '0)))
    `GDV_PROVE(read_progress, release_wait_q[h] < READ_WAIT_W'(READ_BOUND))

    // a due read keeps reads out of stage 2, so it trails at most the clean read granted before it was
    // due and then the other host. the turn holds for two hosts, the size proved
    `GDV_PROVE(inv_read_wait_stage,
               (release_wait_q[h] == '0) || !(accept_valid_q && (accept_seg_q.op == SEG_READ)))

    if (NUM_HOSTS == 2) begin : g_two_hosts
      `GDV_PROVE(inv_read_wait_turn,
                 (release_wait_q[h] < READ_WAIT_W'(2))
                 || (u_release_arb.mask_q == ((h == 0) ? NUM_HOSTS'(0) : NUM_HOSTS'(2))))
    end

    // held read queue against the ring
    logic held_match;

    always_comb begin
      logic [RD_TRK_W-1:0] tracker;
      logic [FIFO_COUNT_W-1:0] ahead;
      held_match = 1'b1;
      for (int unsigned k = 0; k < HELD_READ_DEPTH; k++) begin
        tracker = held_q[h][k].ar.tracker;
        ahead   = held_q[h][k].ahead;
        if ((held_valid_q[h][k] != (HELD_COUNT_W'(HELD_PTR_W'(k - held_head_q[h])) < held_count_q[h]))
            || (g_host[h].u_held_reads.valid_q[k] != held_valid_q[h][k])) begin
          held_match = 1'b0;
        end
        if (held_valid_q[h][k]
            && ((g_host[h].u_held_reads.entry_q[k].ar != held_q[h][k].ar) || (held_q[h][k].ar.host != HOST_W'(h))
                || (g_host[h].u_held_reads.reached_q[k] != (ahead == '0)) || (ahead > count_q[h])
                || ((ahead != '0) && (g_host[h].u_held_reads.entry_q[k].barrier != retired_q[h] + WR_SEQ_W'(ahead)))
                || !rd_live_q[tracker] || rd_issued_q[tracker] || (rd_host_q[tracker] != HOST_W'(h)))) begin
          held_match = 1'b0;
        end
      end
    end

    `GDV_PROVE(inv_held_queue,
               held_match && (held_count_q[h] <= HELD_COUNT_W'(HELD_READ_DEPTH))
               && (g_host[h].u_held_reads.rd_ptr_q == held_head_q[h]) && (g_host[h].u_held_reads.wr_ptr_q == held_tail)
               && (g_host[h].u_held_reads.count_ahead_q == held_count_q[h] + HELD_COUNT_W'(held_push)))
  end

  // a held read owns its tracker alone
  logic held_distinct;

  always_comb begin
    logic [NUM_RD_TRACKERS-1:0] held_listed;
    held_listed   = '0;
    held_distinct = 1'b1;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      for (int unsigned k = 0; k < HELD_READ_DEPTH; k++) begin
        if (held_valid_q[h][k]) begin
          if (held_listed[held_q[h][k].ar.tracker]) begin
            held_distinct = 1'b0;
          end
          held_listed[held_q[h][k].ar.tracker] = 1'b1;
        end
      end
    end
  end

  `GDV_PROVE(inv_held_listed, held_distinct && ((rd_issued_q & ~rd_live_q) == '0))

  // read pool free list against the live reads
  localparam int unsigned RD_COUNT_W = $clog2(NUM_RD_TRACKERS + 1);
  logic [NUM_RD_TRACKERS-1:0] rd_listed;
  logic                       rd_listed_distinct;
  logic [     RD_COUNT_W-1:0] rd_listed_count;

  always_comb begin
    rd_listed          = '0;
    rd_listed_distinct = 1'b1;
    rd_listed_count    = u_rd_pool.free_count_q;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (u_rd_pool.push_valid_q[h]) begin
        if (rd_listed[u_rd_pool.push_index_q[h]]) begin
          rd_listed_distinct = 1'b0;
        end
        rd_listed[u_rd_pool.push_index_q[h]] = 1'b1;
        rd_listed_count = rd_listed_count - 1'b1;
      end
    end
    for (int unsigned j = 0; j < NUM_RD_TRACKERS; j++) begin
      if (RD_COUNT_W'(j) < rd_listed_count) begin
        if (rd_listed[u_rd_pool.list_q[RD_TRK_W'(u_rd_pool.rd_ptr_q+RD_TRK_W'(j))]]) begin
          rd_listed_distinct = 1'b0;
        end
        rd_listed[u_rd_pool.list_q[RD_TRK_W'(u_rd_pool.rd_ptr_q+RD_TRK_W'(j))]] = 1'b1;
      end
    end
  end

  `GDV_PROVE(inv_rd_pool_partition,
             rd_listed_distinct && (rd_live_q == ~rd_listed)
             && (u_rd_pool.wr_ptr_q == RD_TRK_W'(u_rd_pool.rd_ptr_q + rd_listed_count)))

  // a stage-2 read takes a listed tracker, never one whose free is still being written
  `GDV_PROVE(inv_rd_pool_alloc, !read_alloc || (rd_listed_count != '0))

  // read pool counts and flags, the read in stage 2 included
  logic [NUM_HOSTS-1:0][RD_COUNT_W-1:0] rd_live_count;
  logic [NUM_HOSTS-1:0][RD_COUNT_W-1:0] rd_ahead;
  logic [RD_COUNT_W-1:0] rd_spare;

  always_comb begin
    rd_spare = RD_COUNT_W'(NUM_RD_TRACKERS);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      rd_live_count[h] = '0;
      for (int unsigned t = 0; t < NUM_RD_TRACKERS; t++) begin
        rd_live_count[h] = rd_live_count[h] + RD_COUNT_W'(rd_live_q[t] && (rd_host_q[t] == HOST_W'(h)));
      end
      rd_ahead[h] = rd_live_count[h] + RD_COUNT_W'(read_alloc && (accept_host_q == HOST_W'(h)));
      rd_spare = rd_spare - ((rd_ahead[h] > RD_COUNT_W'(RD_RESERVE)) ? rd_ahead[h] : RD_COUNT_W'(RD_RESERVE));
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_rd_pool
    `GDV_PROVE(inv_rd_pool_flags,
               (u_rd_pool.host_count_q[h] == rd_live_count[h]) && (rd_ahead[h] <= RD_COUNT_W'(RD_CAP))
               && (u_rd_pool.below_cap_q[h] == (rd_ahead[h] < RD_COUNT_W'(RD_CAP)))
               && (u_rd_pool.below_reserve_q[h] == (rd_ahead[h] < RD_COUNT_W'(RD_RESERVE)))
               && (u_rd_pool.above_reserve_q[h] == (rd_ahead[h] > RD_COUNT_W'(RD_RESERVE))))
  end

  `GDV_PROVE(inv_rd_pool_spare,
             (u_rd_pool.spare_q == rd_spare) && (u_rd_pool.shared_q == (rd_spare != '0))
             && (u_rd_pool.free_count_q == RD_COUNT_W'(NUM_RD_TRACKERS) - RD_COUNT_W'($countones(rd_live_q))))

  // write trackers of every host
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_shadow_host
    shadow_write_t [WR_CAP-1:0] fifo_d;
    logic [FIFO_COUNT_W-1:0] count_d;
    logic [FIFO_COUNT_W-1:0] issued_d;
    logic [FIFO_COUNT_W-1:0] drop_at;
    logic exclusive;

    assign push[h]  = tracker_sched_aw_valid && (tracker_sched_aw.host == HOST_W'(h));
    assign pop_b[h] = route_tracker_b_valid && (route_tracker_b.host == HOST_W'(h));
    assign pop[h]   = pop_b[h] || retire_drop[h];
    assign fail[h]  = retire_drop[h] || (pop_b[h] && route_tracker_b.resp[1]);
    assign head[h]  = fifo_q[h][0];
    // the proof drops the next write in order; a testbench may have issued writes ahead of it unseen
    always_comb begin
      drop_hit[h] = 1'b0;
      drop_at     = issued_q[h];
      for (int unsigned k = 0; k < WR_CAP; k++) begin
        if (sched_tracker_drop_valid && (FIFO_COUNT_W'(k) < count_q[h]) && (FIFO_COUNT_W'(k) >= issued_q[h])
            && (ISSUE_ON_B || (FIFO_COUNT_W'(k) == issued_q[h]))
            && (fifo_q[h][k].tracker == sched_tracker_drop_tracker)) begin
          drop_hit[h] = 1'b1;
          drop_at     = FIFO_COUNT_W'(k);
        end
      end
    end

    assign issue[h] = env_issue[h] && (issued_q[h] < count_q[h]) && !drop_hit[h]
                   && (drops_owed_q[h] == FIFO_COUNT_W'(tracker_sched_drop_retire[h]));

    always_comb begin
      fifo_d   = fifo_q[h];
      count_d  = count_q[h];
      issued_d = issued_q[h];
      if (drop_hit[h]) begin
        fifo_d[drop_at].dropped = 1'b1;
        issued_d                = drop_at + 1'b1;
      end else if (issue[h]) begin
        issued_d = issued_d + 1'b1;
      end
      if (pop[h]) begin
        for (int unsigned k = 0; k + 1 < WR_CAP; k++) begin
          fifo_d[k] = fifo_d[k+1];
        end
        count_d  = count_d - 1'b1;
        issued_d = (issued_d == '0) ? '0 : issued_d - 1'b1;
      end
      if (push[h]) begin
        fifo_d[count_d] = new_write;
        count_d         = count_d + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fifo_q[h]               <= '0;
        count_q[h]              <= '0;
        issued_q[h]             <= '0;
        drops_owed_q[h]         <= '0;
        retired_q[h]            <= '0;
        win_dec_expect_q[h]     <= 1'b0;
        win_dec_window_q[h]     <= '0;
        drop_retire_expect_q[h] <= 1'b0;
      end else begin
        fifo_q[h] <= fifo_d;
        count_q[h] <= count_d;
        issued_q[h] <= issued_d;
        drops_owed_q[h]         <= drops_owed_q[h] + FIFO_COUNT_W'(drop_hit[h])
                                 - FIFO_COUNT_W'(tracker_sched_drop_retire[h]);
        retired_q[h] <= retired_q[h] + WR_SEQ_W'(pop[h]);
        win_dec_expect_q[h] <= pop[h];
        win_dec_window_q[h] <= head[h].window;
        drop_retire_expect_q[h] <= retire_drop[h];
      end
    end

    always_comb begin
      exclusive = 1'b1;
      for (int unsigned o = 0; o < NUM_HOSTS; o++) begin
        for (int unsigned k = 0; k < WR_CAP; k++) begin
          if ((FIFO_COUNT_W'(k) < count_q[o]) && (fifo_q[o][k].tracker == tracker_sched_aw.tracker)) begin
            exclusive = 1'b0;
          end
        end
      end
    end

    // memory b only for the oldest write, once issued
    `GDV_ASSUME(b_for_issued,
                !pop_b[h] || ((count_q[h] != '0) && ((issued_q[h] != '0) || ISSUE_ON_B)
                && !head[h].dropped))

    // retire order and ownership
    `GDV_PROVE(retire_oldest,
               !pop[h] || ((count_q[h] != '0) && (retire_index[h] == head[h].tracker)))
    `GDV_PROVE(retire_state_oldest,
               !pop[h] || ((retire_state[h].group == head[h].group)
               && (retire_state[h].epoch == head[h].epoch) && (retire_state[h].persistent == head[h].persistent)
               && (retire_state[h].window == head[h].window)))
    `GDV_PROVE(drop_retire_head,
               !retire_drop[h] || (!pop_b[h] && (count_q[h] != '0) && head[h].dropped))
    `GDV_PROVE(drop_retire_pulse, tracker_sched_drop_retire[h] == drop_retire_expect_q[h])
    `GDV_PROVE(win_dec_order,
               (tracker_ingress_win_dec_valid[h] == win_dec_expect_q[h])
               && (!win_dec_expect_q[h] || (tracker_ingress_win_dec_window[h] == win_dec_window_q[h])))
    `GDV_PROVE(alloc_exclusive, !push[h] || exclusive)
    `GDV_PROVE(alloc_cap, !push[h] || pop[h] || (count_q[h] < FIFO_COUNT_W'(WR_CAP)))
    `GDV_PROVE(retire_seq_count, tracker_regs_retire_seq[h] == retired_q[h])
    `GDV_PROVE(inv_alloc_seq, alloc_seq_q[h] == retired_q[h] + WR_SEQ_W'(count_q[h]))
    `GDV_PROVE(pool_host_count, u_wr_pool.host_count_q[h] == POOL_COUNT_W'(count_q[h]))

    // write order state against the shadow, which the induction needs
    logic links_match;
    logic drops_ordered;
    logic [FIFO_COUNT_W-1:0] dropped_count;

    always_comb begin
      links_match   = 1'b1;
      drops_ordered = 1'b1;
      dropped_count = '0;
      for (int unsigned k = 0; k < WR_CAP; k++) begin
        if (FIFO_COUNT_W'(k) < count_q[h]) begin
          if ((k + 1 < WR_CAP) && (FIFO_COUNT_W'(k + 1) < count_q[h])
              && (u_wr_order.next_q[fifo_q[h][k].tracker] != fifo_q[h][k+1].tracker)) begin
            links_match = 1'b0;
          end
          if (u_wr_order.mark_q[fifo_q[h][k].tracker] != fifo_q[h][k].dropped) begin
            links_match = 1'b0;
          end
          if (u_wr_order.u_state_ram.mem_q[fifo_q[h][k].tracker][STATE_W-1:LINE_STATE_W]
              != shadow_state(
                  fifo_q[h][k]
              )) begin
            links_match = 1'b0;
          end
          if (u_wr_order.u_drop_ram.mem_q[fifo_q[h][k].tracker][STATE_W-1:LINE_STATE_W]
              != shadow_state(fifo_q[h][k])) begin
            links_match = 1'b0;
          end
          if (fifo_q[h][k].dropped && (FIFO_COUNT_W'(k) >= issued_q[h])) begin
            drops_ordered = 1'b0;
          end
          if ((k + 1 < WR_CAP) && (FIFO_COUNT_W'(k + 1) < issued_q[h]) && fifo_q[h][k].dropped
              && !fifo_q[h][k+1].dropped) begin
            drops_ordered = 1'b0;
          end
          dropped_count = dropped_count + FIFO_COUNT_W'(fifo_q[h][k].dropped);
        end
      end
    end

    assign count_ahead[h] = POOL_COUNT_W'(count_q[h]) + POOL_COUNT_W'(accept_valid_q && (accept_seg_q.op == SEG_WRITE)
                                                                      && (accept_host_q == HOST_W'(h)));

    `GDV_PROVE(inv_pool_flags,
               (u_wr_pool.below_cap_q[h] == (count_ahead[h] < POOL_COUNT_W'(WR_CAP)))
               && (u_wr_pool.below_reserve_q[h] == (count_ahead[h] < POOL_COUNT_W'(WR_RESERVE)))
               && (u_wr_pool.above_reserve_q[h] == (count_ahead[h] > POOL_COUNT_W'(WR_RESERVE))))
    `GDV_PROVE(inv_head_mark, (count_q[h] == '0) || (u_wr_order.head_mark_q[h] == head[h].dropped))
    `GDV_PROVE(inv_order_count,
               (u_wr_order.count_q[h] == POOL_COUNT_W'(count_q[h]))
               && (count_q[h] <= FIFO_COUNT_W'(WR_CAP)) && (issued_q[h] <= count_q[h]))
    `GDV_PROVE(inv_order_ends,
               (count_q[h] == '0) || ((u_wr_order.head_q[h] == head[h].tracker)
               && (u_wr_order.tail_q[h] == fifo_q[h][count_q[h]-1'b1].tracker)))
    `GDV_PROVE(inv_order_links, links_match)
    `GDV_PROVE(inv_drops,
               drops_ordered
               && (drops_owed_q[h] == dropped_count + FIFO_COUNT_W'(drop_retire_expect_q[h])))
    `GDV_PROVE(inv_head_state,
               !u_wr_order.head_valid_q[h] || ((count_q[h] != '0)
               && (u_wr_order.head_state_q[h][STATE_W-1:LINE_STATE_W] == shadow_state(
               head[h]))))
    `GDV_PROVE(inv_head_one,
               (32'(u_wr_order.head_valid_q[h]) + 32'(u_wr_order.inflight_q[h]) + 32'(u_wr_order.refill_q[h]))
               == 32'(count_q[h] != '0))
    `GDV_PROVE(inv_head_link,
               (count_q[h] < FIFO_COUNT_W'(2)) || (u_wr_order.link_q[h] == fifo_q[h][1].tracker))
    `GDV_PROVE(inv_head_refill,
               !u_wr_order.refill_q[h]
               || (u_wr_order.drop_rd_data[STATE_W-1:LINE_STATE_W] == shadow_state(head[h])))
    `GDV_PROVE(inv_head_fetch,
               !u_wr_order.inflight_q[h] || ((count_q[h] != '0) && !u_wr_order.head_valid_q[h]
               && (u_wr_order.ram_rd_data[STATE_W-1:LINE_STATE_W] == shadow_state(
               head[h]))))

    // epoch accounting per group
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_shadow_group
      logic [EPOCH_W-1:0] oldest;
      logic               grp_err_expect;

      assign close[h][g] = tracker_flush_op_valid && (tracker_flush_op.host == HOST_W'(h))
                        && (tracker_flush_op.group == GROUP_W'(g))
                        && (tracker_flush_op.op inside {SEG_FLUSH, SEG_SYNC});
      assign oldest = current_q[h][g] - EPOCH_W'(pending_q[h][g]);
      assign grp_err_expect = pop[h] && fail[h] && head[h].persistent && (head[h].group == GROUP_W'(g));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          current_q[h][g] <= '0;
          pending_q[h][g] <= '0;
        end else begin
          current_q[h][g] <= current_q[h][g] + EPOCH_W'(close[h][g]);
          pending_q[h][g] <= pending_q[h][g] + PENDING_W'(close[h][g])
                           - PENDING_W'(flush_tracker_epoch_free[h][g]);
        end
      end

      // a flush frees only its own epoch, once that epoch is idle
      `GDV_ASSUME(free_when_idle,
                  !flush_tracker_epoch_free[h][g]
                  || ((pending_q[h][g] != '0) && (epoch_count_q[h][g][oldest] == '0)))

      `GDV_PROVE(close_current, !close[h][g] || (tracker_flush_op.epoch == current_q[h][g]))
      `GDV_PROVE(close_room, !close[h][g] || (pending_q[h][g] < PENDING_W'(NUM_EPOCHS)))
      `GDV_PROVE(write_open_epoch,
                 !(push[h] && tracker_sched_aw.persistent && (accept_seg_q.group == GROUP_W'(g)))
                 || (pending_q[h][g] < PENDING_W'(NUM_EPOCHS)))
      `GDV_PROVE(grp_err_on_fail, tracker_flush_grp_err_set[h][g] == grp_err_expect)
      `GDV_PROVE(grp_err_with_busy, !tracker_flush_grp_err_set[h][g] || (tracker_flush_epoch_busy[h][g] != '0))
      `GDV_PROVE(epoch_drained, (count_q[h] != '0) || (g_host[h].u_epoch_table.count_q[g] == '0))
      `GDV_PROVE(epoch_pointer, g_host[h].u_epoch_table.current_q[g] == current_q[h][g])
      `GDV_PROVE(inv_epoch_pending,
                 (g_host[h].u_epoch_table.pending_q[g] == pending_q[h][g])
                 && (g_host[h].u_epoch_table.pending_ahead_q[g] == pending_q[h][g] + PENDING_W'(accept_valid_q
                     && (accept_host_q == HOST_W'(h)) && (accept_seg_q.group == GROUP_W'(g))
                     && (accept_seg_q.op inside {SEG_FLUSH, SEG_SYNC})))
                 && (pending_q[h][g] <= PENDING_W'(NUM_EPOCHS)))

      for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_shadow_epoch
        logic inc;
        logic dec;

        assign inc = push[h] && new_write.persistent && (new_write.group == GROUP_W'(g))
                  && (new_write.epoch == EPOCH_W'(e));
        assign dec = pop[h] && head[h].persistent && (head[h].group == GROUP_W'(g))
                  && (head[h].epoch == EPOCH_W'(e));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            epoch_count_q[h][g][e] <= '0;
            epoch_err_q[h][g][e]   <= 1'b0;
          end else begin
            epoch_count_q[h][g][e] <= epoch_count_q[h][g][e] + EPOCH_COUNT_W'(inc) - EPOCH_COUNT_W'(dec);
            if (dec && fail[h]) begin
              epoch_err_q[h][g][e] <= 1'b1;
            end else if (flush_tracker_epoch_free[h][g] && (oldest == EPOCH_W'(e))) begin
              epoch_err_q[h][g][e] <= 1'b0;
            end
          end
        end

        `GDV_PROVE(epoch_count, g_host[h].u_epoch_table.count_q[g][e] == epoch_count_q[h][g][e])
        `GDV_PROVE(epoch_no_wrap, epoch_count_q[h][g][e] <= EPOCH_COUNT_W'(WR_CAP))
        `GDV_PROVE(epoch_no_underflow, !dec || (epoch_count_q[h][g][e] != '0))
        `GDV_PROVE(epoch_busy, tracker_flush_epoch_busy[h][g][e] == (epoch_count_q[h][g][e] != '0))
        `GDV_PROVE(epoch_err, tracker_flush_epoch_err[h][g][e] == epoch_err_q[h][g][e])

        logic [EPOCH_COUNT_W-1:0] live_writes;

        always_comb begin
          live_writes = '0;
          for (int unsigned k = 0; k < WR_CAP; k++) begin
            if ((FIFO_COUNT_W'(k) < count_q[h]) && fifo_q[h][k].persistent && (fifo_q[h][k].group == GROUP_W'(g))
                && (fifo_q[h][k].epoch == EPOCH_W'(e))) begin
              live_writes = live_writes + 1'b1;
            end
          end
        end

        `GDV_PROVE(inv_epoch_writes, epoch_count_q[h][g][e] == live_writes)
      end
    end
  end

  // pool occupancy
  `GDV_PROVE(pool_free_count, u_wr_pool.free_count_q == POOL_COUNT_W'(NUM_WR_TRACKERS) - live_total)

  // free list and live trackers partition the pool
  logic [NUM_WR_TRACKERS-1:0] live;
  logic [NUM_WR_TRACKERS-1:0] listed;
  logic                       live_distinct;
  logic [   POOL_COUNT_W-1:0] listed_count;

  always_comb begin
    live          = '0;
    listed        = '0;
    live_distinct = 1'b1;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      for (int unsigned k = 0; k < WR_CAP; k++) begin
        if (FIFO_COUNT_W'(k) < count_q[h]) begin
          if (live[fifo_q[h][k].tracker]) begin
            live_distinct = 1'b0;
          end
          live[fifo_q[h][k].tracker] = 1'b1;
        end
      end
    end
    listed_count = u_wr_pool.free_count_q;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (u_wr_pool.push_valid_q[h]) begin
        if (listed[u_wr_pool.push_index_q[h]]) begin
          live_distinct = 1'b0;
        end
        listed[u_wr_pool.push_index_q[h]] = 1'b1;
        listed_count = listed_count - 1'b1;
      end
    end
    for (int unsigned j = 0; j < NUM_WR_TRACKERS; j++) begin
      if (POOL_COUNT_W'(j) < listed_count) begin
        if (listed[u_wr_pool.list_q[WR_TRK_W'(u_wr_pool.rd_ptr_q+WR_TRK_W'(j))]]) begin
          live_distinct = 1'b0;
        end
        listed[u_wr_pool.list_q[WR_TRK_W'(u_wr_pool.rd_ptr_q+WR_TRK_W'(j))]] = 1'b1;
      end
    end
  end

  `GDV_PROVE(
      inv_pool_partition,
      live_distinct && (live == ~listed) && (u_wr_pool.wr_ptr_q == WR_TRK_W'(u_wr_pool.rd_ptr_q + listed_count)))

  // a registered free's list slot follows the write pointer, in host order
  logic wr_push_ptr_ok;
  logic rd_push_ptr_ok;

  always_comb begin
    logic [WR_TRK_W-1:0] wr_next;
    logic [RD_TRK_W-1:0] rd_next;
    wr_push_ptr_ok = 1'b1;
    rd_push_ptr_ok = 1'b1;
    wr_next = u_wr_pool.wr_ptr_q;
    rd_next = u_rd_pool.wr_ptr_q;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (u_wr_pool.push_valid_q[h]) begin
        wr_push_ptr_ok = wr_push_ptr_ok && (u_wr_pool.push_ptr_q[h] == wr_next);
        wr_next = wr_next + 1'b1;
      end
      if (u_rd_pool.push_valid_q[h]) begin
        rd_push_ptr_ok = rd_push_ptr_ok && (u_rd_pool.push_ptr_q[h] == rd_next);
        rd_next = rd_next + 1'b1;
      end
    end
  end

  `GDV_PROVE(inv_pool_push_ptr, wr_push_ptr_ok)
  `GDV_PROVE(inv_rd_pool_push_ptr, rd_push_ptr_ok)

  // allocation flags count the write in stage 2
  logic [POOL_COUNT_W-1:0] spare;

  always_comb begin
    spare = POOL_COUNT_W'(NUM_WR_TRACKERS);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (count_ahead[h] > POOL_COUNT_W'(WR_RESERVE)) begin
        spare = spare - count_ahead[h];
      end else begin
        spare = spare - POOL_COUNT_W'(WR_RESERVE);
      end
    end
  end

  `GDV_PROVE(inv_pool_spare, (u_wr_pool.spare_q == spare) && (u_wr_pool.shared_q == (spare != '0)))
  `GDV_PROVE(inv_marks_live, (u_wr_order.mark_q & ~live) == '0)

  // an idle flag means every write tracker is back in the pool
  `GDV_PROVE(idle_free,
             !tracker_drain_idle
             || ((u_wr_pool.free_count_q == POOL_COUNT_W'(NUM_WR_TRACKERS)) && (host_trackers == '0)))
  `GDV_PROVE(
      inv_stage,
      (valid_s2_q == accept_valid_q) && (!accept_valid_q || ((host_s2_q == accept_host_q) && (seg_s2_q == accept_seg_q))))

endmodule

bind gdv_wr_tracker gdv_wr_tracker_prop u_prop (.*);
