module tb_gdv_wr_tracker;
  import gdv_pkg::*;
  import gdv_case_pkg::*;

  localparam int unsigned AW_DEPTH = 8;
  localparam int unsigned AR_DEPTH = 8;
  localparam int unsigned REG_DEPTH = REG_QUEUE_DEPTH;
  localparam int unsigned PHASE_LIMIT = 200_000;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned RANDOM_SEGMENTS = 6_000;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  typedef struct {
    int                    host;
    int                    index;
    logic [MEM_ADDR_W-1:0] addr;
    int                    beats;
    bit                    persistent;
    int                    group;
    int                    window;
    bit                    last;
    int                    flush_no;
    int                    tracker;
    bit                    drop;
    bit                    retired;
    bit                    failed;
    longint                b_due;
  } write_t;

  typedef struct {
    int                    host;
    logic [MEM_ADDR_W-1:0] addr;
    int                    beats;
    bit                    last;
    int                    window;
    int                    slot;
    bit                    stale;
    int                    writes_before;
    int                    tracker;
    bit                    ar_done;
    longint                arrive;
  } read_t;

  typedef struct {
    seg_t seg;
    bit   down;
    int   writes_before;
    int   flush_no;
  } op_t;

  typedef enum int {
    CMD_SET,
    CMD_HOLD,
    CMD_NEW_BASE,
    CMD_WRITE,
    CMD_READ,
    CMD_FLUSH,
    CMD_SYNC,
    CMD_REG_WRITE,
    CMD_REPEAT,
    CMD_END,
    CMD_WAIT,
    CMD_WAIT_RETIRED,
    CMD_FINISH,
    CMD_EXPECT_WAITING,
    CMD_EXPECT_WRITE_TRACKERS,
    CMD_EXPECT_READ_TRACKERS,
    CMD_EXPECT_WRITE_POOL_FULL,
    CMD_EXPECT_MERGES
  } command_e;

  typedef struct {
    command_e kind;
    int       arg[6];
    string    where;
  } command_t;

  // dut ports
  logic                                                          clk;
  logic                                                          rst_n;
  logic          [NUM_HOSTS-1:0]                                 host_link_up;
  logic          [NUM_HOSTS-1:0]                                 ingress_tracker_seg_valid;
  seg_t          [NUM_HOSTS-1:0]                                 ingress_tracker_seg;
  logic          [NUM_HOSTS-1:0]                                 tracker_ingress_seg_ready;
  logic                                                          tracker_sched_aw_valid;
  aw_seg_t                                                       tracker_sched_aw;
  logic          [NUM_HOSTS-1:0]                                 sched_tracker_aw_afull;
  logic                                                          tracker_sched_ar_valid;
  ar_seg_t                                                       tracker_sched_ar;
  logic          [NUM_HOSTS-1:0]                                 sched_tracker_ar_afull;
  logic                                                          sched_tracker_drop_valid;
  logic          [ WR_TRK_W-1:0]                                 sched_tracker_drop_tracker;
  logic          [NUM_HOSTS-1:0]                                 tracker_sched_drop_retire;
  logic                                                          route_tracker_b_valid;
  mem_b_t                                                        route_tracker_b;
  logic                                                          tracker_route_rd_alloc_valid;
  rd_trk_alloc_t                                                 tracker_route_rd_alloc;
  logic          [NUM_HOSTS-1:0]                                 route_tracker_rd_free_valid;
  logic          [NUM_HOSTS-1:0][  RD_TRK_W-1:0]                 route_tracker_rd_free_tracker;
  logic          [NUM_HOSTS-1:0]                                 tracker_ingress_win_dec_valid;
  logic          [NUM_HOSTS-1:0][     WIN_W-1:0]                 tracker_ingress_win_dec_window;
  logic                                                          tracker_flush_op_valid;
  flush_op_t                                                     tracker_flush_op;
  logic          [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy;
  logic          [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err;
  logic          [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 tracker_flush_grp_err_set;
  logic          [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_tracker_epoch_free;
  logic                                                          tracker_regs_op_valid;
  reg_op_t                                                       tracker_regs_op;
  logic          [NUM_HOSTS-1:0]                                 regs_tracker_op_afull;
  logic          [NUM_HOSTS-1:0][  WR_SEQ_W-1:0]                 tracker_regs_retire_seq;
  logic          [NUM_HOSTS-1:0]                                 tracker_regs_mem_err;
  logic          [NUM_HOSTS-1:0]                                 tracker_regs_err_count;
  logic                                                          tracker_drain_idle;
  logic          [NUM_HOSTS-1:0]                                 tracker_drain_busy;
  logic          [NUM_HOSTS-1:0][HOST_TRK_COUNT_W-1:0]           tracker_drain_trackers;

  gdv_wr_tracker u_dut (.*);

  // testbench state
  write_t                                 writes              [              $];
  read_t                                  reads               [              $];
  int                                     outstanding         [      NUM_HOSTS] [         $];
  int                                     expect_aw           [      NUM_HOSTS] [         $];
  int                                     expect_rd           [      NUM_HOSTS] [         $];
  op_t                                    expect_flush        [      NUM_HOSTS] [         $];
  op_t                                    expect_reg          [      NUM_HOSTS] [         $];
  seg_t                                   stimulus            [      NUM_HOSTS] [         $];
  int                                     aw_queue            [      NUM_HOSTS] [         $];
  int                                     b_queue             [      NUM_HOSTS] [         $];
  int                                     ar_queue            [      NUM_HOSTS] [         $];
  int                                     rd_order            [      NUM_HOSTS] [         $];
  int                                     reg_queue           [      NUM_HOSTS] [         $];
  int                                     ring                [      NUM_HOSTS] [NUM_GROUPS] [$];
  int                                     own_count           [      NUM_HOSTS] [NUM_GROUPS] [int];
  bit                                     own_fail            [      NUM_HOSTS] [NUM_GROUPS] [int];
  int                                     flush_count         [      NUM_HOSTS] [NUM_GROUPS];
  int                                     flush_done          [      NUM_HOSTS] [NUM_GROUPS];
  int                                     write_count         [      NUM_HOSTS];
  int                                     retire_count        [      NUM_HOSTS];
  int                                     drops_waiting       [      NUM_HOSTS];
  int                                     wr_by_tracker       [NUM_WR_TRACKERS];
  int                                     rd_by_tracker       [NUM_RD_TRACKERS];

  // expectations carried to the next cycle
  bit     [NUM_HOSTS-1:0]                 b_last;
  bit     [NUM_HOSTS-1:0]                 b_last_fail;
  bit     [NUM_HOSTS-1:0]                 b_last_persistent;
  int                                     b_last_window       [      NUM_HOSTS];
  logic   [NUM_HOSTS-1:0][NUM_GROUPS-1:0] grp_err_seen;
  logic   [NUM_HOSTS-1:0][NUM_GROUPS-1:0] grp_err_b_part;
  int                                     free_tracker_next   [      NUM_HOSTS];
  bit     [NUM_HOSTS-1:0][NUM_GROUPS-1:0] epoch_free_next;

  // knobs
  bit     [NUM_HOSTS-1:0]                 b_hold;
  int                                     b_latency_min;
  int                                     b_latency_max;
  int                                     err_percent;
  int                                     gap_percent;
  int                                     aw_issue_percent;
  int                                     ar_issue_percent;
  int                                     rd_free_percent;
  int                                     reg_release_percent;
  int                                     flush_percent;
  bit                                     directed;

  longint                                 cycle;
  int                                     errors;
  string                                  first_error;
  int                                     same_cycle_merges;
  int                                     held_total;
  int                                     held_max;
  bit                                     check_enable;
  string                                  case_dir;
  logic   [MEM_ADDR_W-1:0]                base_high;
  int                                     base_offset;

  task automatic fail(input string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  endtask

  function automatic int chance(input int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // 64-byte lines of a segment
  function automatic longint first_line(input logic [MEM_ADDR_W-1:0] addr);
    return longint'(addr >> ROW_LSB);
  endfunction

  function automatic longint last_line(input logic [MEM_ADDR_W-1:0] addr, input int beats);
    return longint'((addr + MEM_ADDR_W'((beats + 1) * 32) - 1) >> ROW_LSB);
  endfunction

  function automatic bit overlap(input logic [MEM_ADDR_W-1:0] a, input int a_beats,
                                 input logic [MEM_ADDR_W-1:0] b, input int b_beats);
    return (first_line(a) <= last_line(b, b_beats)) && (first_line(b) <= last_line(a, a_beats));
  endfunction

  function automatic int rows_of(input logic [MEM_ADDR_W-1:0] addr, input int beats);
    return int'(last_line(addr, beats) - first_line(addr));
  endfunction

  // segment builders
  function automatic logic [MEM_ADDR_W-1:0] pick_addr(input int block, input int first_beat);
    logic [MEM_ADDR_W-1:0] high;
    case ($urandom_range(
        3
    ))
      0: high = '0;
      1: high = MEM_ADDR_W'(1) << 20;
      2: high = MEM_ADDR_W'(1) << 33;
      default: high = MEM_ADDR_W'(5) << 40;
    endcase
    return high | MEM_ADDR_W'(block << BLOCK_LSB) | MEM_ADDR_W'(first_beat << BEAT_LSB);
  endfunction

  function automatic seg_t make_mem(input seg_op_e op, input logic [MEM_ADDR_W-1:0] addr,
                                    input int beats, input int group, input bit persistent);
    seg_t seg;
    seg            = '0;
    seg.op         = op;
    seg.addr       = addr;
    seg.beats      = SEG_BEAT_W'(beats);
    seg.group      = GROUP_W'(group);
    seg.persistent = persistent;
    seg.window     = WIN_W'($urandom_range(NUM_WINDOWS - 1));
    seg.last       = 1'($urandom_range(1));
    seg.stale      = (chance(3) != 0);
    seg.rd_slot    = RD_SLOT_W'($urandom);
    return seg;
  endfunction

  function automatic seg_t random_mem(input seg_op_e op, input int blocks);
    int first_beat;
    int beats;
    first_beat = $urandom_range(7);
    beats      = $urandom_range(7 - first_beat);
    return make_mem(
        op,
        pick_addr(
            $urandom_range(blocks - 1), first_beat
        ),
        beats,
        $urandom_range(
            NUM_GROUPS - 1
        ),
        chance(
            80) != 0
    );
  endfunction

  function automatic seg_t make_ctrl(input seg_op_e op, input int group);
    seg_t seg;
    seg            = '0;
    seg.op         = op;
    seg.group      = GROUP_W'(group);
    seg.reg_offset = REG_OFFSET_W'($urandom);
    seg.reg_wdata  = $urandom;
    seg.rd_slot    = RD_SLOT_W'($urandom);
    seg.stale      = (chance(3) != 0);
    return seg;
  endfunction

  function automatic seg_t random_seg(input int blocks);
    int pick;
    pick = $urandom_range(99);
    if (pick < 42) return random_mem(SEG_WRITE, blocks);
    if (pick < 72) return random_mem(SEG_READ, blocks);
    if (pick < 78) return make_ctrl(SEG_FLUSH, $urandom_range(NUM_GROUPS - 1));
    if (pick < 81) return make_ctrl(SEG_SYNC, $urandom_range(NUM_GROUPS - 1));
    if (pick < 84) return make_ctrl(SEG_GRP_WRITE, $urandom_range(NUM_GROUPS - 1));
    if (pick < 94) return make_ctrl(SEG_REG_WRITE, 0);
    return make_ctrl(SEG_REG_READ, 0);
  endfunction

  // model of the contract: a segment enters the ordering point
  task automatic accept(input int h, input seg_t seg_in);
    seg_t seg;
    op_t  op;
    seg              = seg_in;
    op.seg           = seg;
    op.down          = !host_link_up[h];
    op.writes_before = write_count[h];
    op.flush_no      = 0;
    case (seg.op)
      SEG_WRITE: begin
        write_t w;
        w.host       = h;
        w.index      = write_count[h];
        w.addr       = seg.addr;
        w.beats      = int'(seg.beats);
        w.persistent = seg.persistent;
        w.group      = int'(seg.group);
        w.window     = int'(seg.window);
        w.last       = seg.last;
        w.flush_no   = flush_count[h][seg.group];
        w.tracker    = -1;
        w.drop       = 0;
        w.retired    = 0;
        w.failed     = 0;
        w.b_due      = NEVER;
        writes.push_back(w);
        outstanding[h].push_back(writes.size() - 1);
        expect_aw[h].push_back(writes.size() - 1);
        write_count[h]++;
      end
      SEG_READ: begin
        read_t r;
        r.host          = h;
        r.addr          = seg.addr;
        r.beats         = int'(seg.beats);
        r.last          = seg.last;
        r.window        = int'(seg.window);
        r.slot          = int'(seg.rd_slot);
        r.stale         = seg.stale || op.down;
        r.writes_before = write_count[h];
        r.tracker       = -1;
        r.ar_done       = 0;
        r.arrive        = NEVER;
        reads.push_back(r);
        expect_rd[h].push_back(reads.size() - 1);
      end
      SEG_FLUSH, SEG_SYNC, SEG_GRP_WRITE: begin
        op.flush_no = flush_count[h][seg.group];
        if (seg.op != SEG_GRP_WRITE) begin
          flush_count[h][seg.group]++;
        end
        expect_flush[h].push_back(op);
      end
      default: begin
        expect_reg[h].push_back(op);
      end
    endcase
  endtask

  function automatic bit expected_stale(input op_t op, input int h);
    return op.seg.stale || op.down || !host_link_up[h];
  endfunction

  // a write leaves, by b or by drop
  task automatic retire_write(input int h, input bit by_drop, input bit b_err);
    int id;
    if (outstanding[h].size() == 0) begin
      fail($sformatf("host %0d retire with no write outstanding", h));
      return;
    end
    id = outstanding[h].pop_front();
    if (writes[id].drop != by_drop) begin
      fail($sformatf("host %0d write %0d retired by %s", h, writes[id].index, by_drop ? "drop" : "b"
           ));
    end
    writes[id].retired = 1;
    writes[id].failed  = by_drop || b_err;
    if (writes[id].persistent) begin
      own_count[h][writes[id].group][writes[id].flush_no]--;
      if (writes[id].failed) begin
        own_fail[h][writes[id].group][writes[id].flush_no] = 1;
      end
    end
    if (writes[id].tracker >= 0) begin
      wr_by_tracker[writes[id].tracker] = -1;
    end
    retire_count[h]++;
  endtask

  // epoch state as the contract defines it
  task automatic check_epochs();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        bit [NUM_EPOCHS-1:0] busy;
        bit [NUM_EPOCHS-1:0] err;
        busy = '0;
        err  = '0;
        for (int f = flush_done[h][g]; f <= flush_count[h][g]; f++) begin
          if (own_count[h][g].exists(f) && own_count[h][g][f] != 0) begin
            busy[f%NUM_EPOCHS] = 1;
          end
          if (own_fail[h][g].exists(f) && own_fail[h][g][f]) begin
            err[f%NUM_EPOCHS] = 1;
          end
        end
        if (tracker_flush_epoch_busy[h][g] != busy) begin
          fail($sformatf(
               "host %0d group %0d busy %b expected %b", h, g, tracker_flush_epoch_busy[h][g], busy
               ));
        end
        if (tracker_flush_epoch_err[h][g] != err) begin
          fail($sformatf(
               "host %0d group %0d err %b expected %b", h, g, tracker_flush_epoch_err[h][g], err));
        end
      end
    end
  endtask

  // registered retire effects of the previous cycle, drops included
  task automatic check_retire_effects();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      bit win_expected;
      int window;
      logic [NUM_GROUPS-1:0] grp_expected;
      win_expected = b_last[h];
      window       = b_last_window[h];
      grp_expected = grp_err_b_part[h];
      if (tracker_sched_drop_retire[h]) begin
        int id;
        if (drops_waiting[h] == 0) begin
          fail($sformatf("host %0d drop retire with no drop sent", h));
        end else begin
          drops_waiting[h]--;
        end
        if (b_last[h]) begin
          fail($sformatf("host %0d b and drop retire in one cycle", h));
        end
        if (outstanding[h].size() != 0) begin
          id           = outstanding[h][0];
          win_expected = 1;
          window       = writes[id].window;
          if (writes[id].persistent) begin
            grp_expected[writes[id].group] = 1;
          end
        end
        retire_write(h, 1, 0);
      end
      if (tracker_ingress_win_dec_valid[h] != win_expected) begin
        fail($sformatf(
             "host %0d win_dec %0b expected %0b", h, tracker_ingress_win_dec_valid[h], win_expected
             ));
      end else if (win_expected && (int'(tracker_ingress_win_dec_window[h]) != window)) begin
        fail(
            $sformatf(
            "host %0d win_dec window %0d expected %0d", h, tracker_ingress_win_dec_window[h], window
            ));
      end
      if (tracker_regs_err_count[h] != (b_last[h] && b_last_fail[h])) begin
        fail($sformatf("host %0d err_count pulse wrong", h));
      end
      if (tracker_regs_mem_err[h] != (b_last[h] && b_last_fail[h] && !b_last_persistent[h])) begin
        fail($sformatf("host %0d mem_err pulse wrong", h));
      end
      if (check_enable && (grp_err_seen[h] != grp_expected)) begin
        fail($sformatf("host %0d grp_err_set %b expected %b", h, grp_err_seen[h], grp_expected));
      end
      if (tracker_regs_retire_seq[h] != WR_SEQ_W'(retire_count[h])) begin
        fail($sformatf(
             "host %0d retire_seq %0d expected %0d",
             h,
             tracker_regs_retire_seq[h],
             WR_SEQ_W'(retire_count[h])
             ));
      end
    end
  endtask

  task automatic check_outputs();
    // write segment
    if (tracker_sched_aw_valid) begin
      int h;
      int id;
      h = int'(tracker_sched_aw.host);
      if (expect_aw[h].size() == 0) begin
        fail($sformatf("host %0d unexpected aw", h));
      end else begin
        id = expect_aw[h].pop_front();
        if (tracker_sched_aw.addr != {writes[id].addr[MEM_ADDR_W-1:ROW_LSB], ROW_LSB'(0)}
            || int'(tracker_sched_aw.rows) != rows_of(
                writes[id].addr, writes[id].beats
            ) || tracker_sched_aw.persistent != writes[id].persistent ||
                tracker_sched_aw.burst_last != writes[id].last) begin
          fail($sformatf("host %0d aw fields wrong for write %0d", h, writes[id].index));
        end
        if (wr_by_tracker[tracker_sched_aw.tracker] != -1) begin
          fail($sformatf("write tracker %0d allocated twice", tracker_sched_aw.tracker));
        end
        wr_by_tracker[tracker_sched_aw.tracker] = id;
        writes[id].tracker = int'(tracker_sched_aw.tracker);
        if (writes[id].persistent && ring[h][writes[id].group].size() >= NUM_EPOCHS) begin
          fail($sformatf("host %0d write counted while four flushes pending", h));
        end
        if (writes[id].persistent) begin
          if (!own_count[h][writes[id].group].exists(writes[id].flush_no)) begin
            own_count[h][writes[id].group][writes[id].flush_no] = 0;
          end
          own_count[h][writes[id].group][writes[id].flush_no]++;
        end
        if (aw_queue[h].size() >= AW_DEPTH) begin
          fail($sformatf("host %0d aw queue overflow", h));
        end
        aw_queue[h].push_back(id);
      end
    end

    // read tracker allocation
    if (tracker_route_rd_alloc_valid) begin
      int h;
      int id;
      h = int'(tracker_route_rd_alloc.host);
      if (expect_rd[h].size() == 0) begin
        fail($sformatf("host %0d unexpected rd_alloc", h));
      end else begin
        id = expect_rd[h].pop_front();
        if (int'(tracker_route_rd_alloc.slot) != reads[id].slot
            || tracker_route_rd_alloc.first_beat != reads[id].addr[BLOCK_LSB-1:BEAT_LSB]
            || int'(tracker_route_rd_alloc.beats) != reads[id].beats
            || tracker_route_rd_alloc.seg_last != reads[id].last
            || int'(tracker_route_rd_alloc.window) != reads[id].window
            || tracker_route_rd_alloc.stale != (reads[id].stale || !host_link_up[h])) begin
          fail($sformatf("host %0d rd_alloc fields wrong", h));
        end
        if (rd_by_tracker[tracker_route_rd_alloc.tracker] != -1) begin
          fail($sformatf("read tracker %0d allocated twice", tracker_route_rd_alloc.tracker));
        end
        rd_by_tracker[tracker_route_rd_alloc.tracker] = id;
        reads[id].tracker = int'(tracker_route_rd_alloc.tracker);
        rd_order[h].push_back(id);
      end
    end

    // flush path
    if (tracker_flush_op_valid) begin
      int  h;
      op_t op;
      h = int'(tracker_flush_op.host);
      if (expect_flush[h].size() == 0) begin
        fail($sformatf("host %0d unexpected flush op", h));
      end else begin
        op = expect_flush[h].pop_front();
        if (tracker_flush_op.op != op.seg.op || tracker_flush_op.group != op.seg.group
            || tracker_flush_op.reg_offset != op.seg.reg_offset
            || tracker_flush_op.reg_wdata != op.seg.reg_wdata
            || tracker_flush_op.tag != op.seg.reg_wdata[FLUSH_TAG_W-1:0]
            || tracker_flush_op.stale != expected_stale(
                op, h
            )) begin
          fail($sformatf("host %0d flush op fields wrong", h));
        end
        if (op.seg.op != SEG_GRP_WRITE) begin
          if (int'(tracker_flush_op.epoch) != (op.flush_no % NUM_EPOCHS)) begin
            fail($sformatf(
                 "host %0d flush epoch %0d expected %0d",
                 h,
                 tracker_flush_op.epoch,
                 op.flush_no % NUM_EPOCHS
                 ));
          end
          if (tracker_flush_op.rd_slot != op.seg.rd_slot && op.seg.op == SEG_SYNC) begin
            fail($sformatf("host %0d sync slot wrong", h));
          end
          if (ring[h][op.seg.group].size() >= NUM_EPOCHS) begin
            fail($sformatf("host %0d group %0d fifth flush passed", h, op.seg.group));
          end
          ring[h][op.seg.group].push_back(op.flush_no);
        end
      end
    end

    // register path
    if (tracker_regs_op_valid) begin
      int  h;
      op_t op;
      h = int'(tracker_regs_op.host);
      if (expect_reg[h].size() == 0) begin
        fail($sformatf("host %0d unexpected register op", h));
      end else begin
        op = expect_reg[h].pop_front();
        if (tracker_regs_op.write != (op.seg.op == SEG_REG_WRITE)
            || tracker_regs_op.offset != op.seg.reg_offset
            || tracker_regs_op.wdata != op.seg.reg_wdata
            || (op.seg.op == SEG_REG_READ && tracker_regs_op.rd_slot != op.seg.rd_slot)
            || tracker_regs_op.stale != expected_stale(
                op, h
            )) begin
          fail($sformatf("host %0d register op fields wrong", h));
        end
        if (tracker_regs_op.barrier != WR_SEQ_W'(op.writes_before)) begin
          fail($sformatf(
               "host %0d register barrier %0d expected %0d",
               h,
               tracker_regs_op.barrier,
               WR_SEQ_W'(op.writes_before)
               ));
        end
        if (reg_queue[h].size() >= REG_DEPTH) begin
          fail($sformatf("host %0d register queue overflow", h));
        end
        reg_queue[h].push_back(op.writes_before);
      end
    end
  endtask

  // b sampled by the dut this cycle
  task automatic commit_b();
    grp_err_b_part = '0;
    b_last         = '0;
    if (route_tracker_b_valid) begin
      int h;
      int id;
      bit b_err;
      h     = int'(route_tracker_b.host);
      b_err = route_tracker_b.resp[1];
      id    = outstanding[h].size() != 0 ? outstanding[h][0] : -1;
      if (id >= 0) begin
        b_last[h]            = 1;
        b_last_fail[h]       = b_err;
        b_last_persistent[h] = writes[id].persistent;
        b_last_window[h]     = writes[id].window;
        if (b_err && writes[id].persistent) begin
          grp_err_b_part[h][writes[id].group] = 1;
        end
        if (u_dut.write_s2 && (int'(u_dut.host_s2_q) == h) && overlap(
                writes[id].addr, writes[id].beats, u_dut.seg_s2_q.addr, int'(u_dut.seg_s2_q.beats)
            )) begin
          same_cycle_merges++;
        end
      end
      retire_write(h, 0, b_err);
    end
  endtask

  // a read may issue only once every earlier overlapping write of its host has retired
  task automatic check_ar();
    if (tracker_sched_ar_valid) begin
      int h;
      int id;
      h  = int'(tracker_sched_ar.host);
      id = rd_by_tracker[tracker_sched_ar.tracker];
      if (id < 0) begin
        fail($sformatf("ar for free read tracker %0d", tracker_sched_ar.tracker));
        return;
      end
      if (reads[id].host != h || reads[id].ar_done
          || tracker_sched_ar.addr != {reads[id].addr[MEM_ADDR_W-1:ROW_LSB], ROW_LSB'(0)}
          || int'(tracker_sched_ar.rows) != rows_of(
              reads[id].addr, reads[id].beats
          )) begin
        fail($sformatf("host %0d ar fields wrong", h));
      end
      foreach (outstanding[h][i]) begin
        int w;
        w = outstanding[h][i];
        if (writes[w].index < reads[id].writes_before && !writes[w].drop && overlap(
                writes[w].addr, writes[w].beats, reads[id].addr, reads[id].beats
            )) begin
          fail($sformatf("host %0d read passes earlier overlapping write %0d", h, writes[w].index));
        end
      end
      reads[id].ar_done = 1;
      if (ar_queue[h].size() >= AR_DEPTH) begin
        fail($sformatf("host %0d ar queue overflow", h));
      end
      ar_queue[h].push_back(id);
    end
  endtask

  // inputs sampled this cycle that change the model
  task automatic commit_inputs();
    if (sched_tracker_drop_valid) begin
      drops_waiting[wr_by_tracker[sched_tracker_drop_tracker] >= 0
                    ? writes[wr_by_tracker[sched_tracker_drop_tracker]].host : 0]++;
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (route_tracker_rd_free_valid[h]) begin
        rd_by_tracker[route_tracker_rd_free_tracker[h]] = -1;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (flush_tracker_epoch_free[h][g]) begin
          int f;
          f = ring[h][g].pop_front();
          own_count[h][g].delete(f);
          own_fail[h][g].delete(f);
          flush_done[h][g]++;
        end
      end
      if (ingress_tracker_seg_valid[h] && tracker_ingress_seg_ready[h]) begin
        accept(h, stimulus[h].pop_front());
      end
    end
  endtask

  // environment for the next cycle
  task automatic drive_next();
    int candidates[$];

    // scheduler issues one aw or drop, and one b a cycle, unless a directed case drives them
    if (!directed) begin
      if (chance(aw_issue_percent) != 0) begin
        candidates.delete();
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (aw_queue[h].size() != 0 && drops_waiting[h] == 0) begin
            candidates.push_back(h);
          end
        end
      end else begin
        candidates.delete();
      end
      sched_tracker_drop_valid <= 1'b0;
      if (candidates.size() != 0) begin
        int h;
        int id;
        h  = candidates[$urandom_range(candidates.size()-1)];
        id = aw_queue[h].pop_front();
        if (writes[id].drop) begin
          sched_tracker_drop_valid   <= 1'b1;
          sched_tracker_drop_tracker <= WR_TRK_W'(writes[id].tracker);
        end else begin
          longint due;
          due = cycle + longint'($urandom_range(b_latency_max, b_latency_min));
          if (b_queue[h].size() != 0 && writes[b_queue[h][$]].b_due >= due) begin
            due = writes[b_queue[h][$]].b_due + 1;
          end
          writes[id].b_due = due;
          b_queue[h].push_back(id);
        end
      end

      // one b a cycle
      candidates.delete();
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (b_queue[h].size() != 0 && writes[b_queue[h][0]].b_due <= cycle && !b_hold[h]
            && outstanding[h].size() != 0 && outstanding[h][0] == b_queue[h][0]) begin
          candidates.push_back(h);
        end
      end
      route_tracker_b_valid <= 1'b0;
      if (candidates.size() != 0) begin
        int h;
        h = candidates[$urandom_range(candidates.size()-1)];
        void'(b_queue[h].pop_front());
        route_tracker_b_valid <= 1'b1;
        route_tracker_b.host  <= HOST_W'(h);
        route_tracker_b.resp  <= (chance(err_percent) != 0) ? RESP_SLVERR : RESP_OKAY;
      end
    end

    // read side: issue, data, in-order free per host
    for (int h = 0; h < NUM_HOSTS; h++) begin
      route_tracker_rd_free_valid[h] <= 1'b0;
      if (ar_queue[h].size() != 0 && chance(ar_issue_percent) != 0) begin
        int id;
        id = ar_queue[h].pop_front();
        reads[id].arrive = cycle + longint'($urandom_range(40, 4));
      end
      if (rd_order[h].size() != 0 && reads[rd_order[h][0]].arrive <= cycle && chance(
              rd_free_percent
          ) != 0) begin
        int id;
        id = rd_order[h].pop_front();
        route_tracker_rd_free_valid[h]   <= 1'b1;
        route_tracker_rd_free_tracker[h] <= RD_TRK_W'(reads[id].tracker);
      end
    end

    // register queues release on the model's own retire count
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (reg_queue[h].size() != 0 && retire_count[h] >= reg_queue[h][0] && chance(
              reg_release_percent
          ) != 0) begin
        void'(reg_queue[h].pop_front());
      end
    end

    // flush rings complete in order once their epoch has drained
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        bit complete;
        complete = 0;
        if (ring[h][g].size() != 0 && chance(flush_percent) != 0) begin
          int f;
          f = ring[h][g][0];
          complete = !own_count[h][g].exists(f) || own_count[h][g][f] == 0;
        end
        flush_tracker_epoch_free[h][g] <= complete;
      end
    end

    // queue levels
    for (int h = 0; h < NUM_HOSTS; h++) begin
      sched_tracker_aw_afull[h] <= (AW_DEPTH - aw_queue[h].size()) < 2;
      sched_tracker_ar_afull[h] <= (AR_DEPTH - ar_queue[h].size()) < 2;
      regs_tracker_op_afull[h]  <= (REG_DEPTH - reg_queue[h].size()) < 2;
    end

    // ordered streams, valid held until ready
    for (int h = 0; h < NUM_HOSTS; h++) begin
      bit keep;
      keep = ingress_tracker_seg_valid[h] && !tracker_ingress_seg_ready[h];
      if (!keep) begin
        if (stimulus[h].size() != 0 && chance(gap_percent) == 0) begin
          ingress_tracker_seg_valid[h] <= 1'b1;
          ingress_tracker_seg[h]       <= stimulus[h][0];
        end else begin
          ingress_tracker_seg_valid[h] <= 1'b0;
          ingress_tracker_seg[h]       <= random_seg(8);
        end
      end
    end
  endtask

  // held-read statistics
  task automatic count_held();
    int held;
    held = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (u_dut.held_push[h]) begin
        held_total++;
      end
    end
    foreach (reads[i]) begin
      if (reads[i].tracker >= 0 && !reads[i].ar_done) held++;
    end
    if (held > held_max) held_max = held;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      check_retire_effects();
      check_epochs();
      check_outputs();
      commit_b();
      check_ar();
      commit_inputs();
      count_held();
      grp_err_seen <= tracker_flush_grp_err_set;
      check_enable <= 1'b1;
      drive_next();
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // phase control
  function automatic bit quiet();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (stimulus[h].size() != 0 || ingress_tracker_seg_valid[h] || outstanding[h].size() != 0
          || expect_aw[h].size() != 0 || expect_rd[h].size() != 0 || expect_flush[h].size() != 0
          || expect_reg[h].size() != 0 || rd_order[h].size() != 0 || reg_queue[h].size() != 0
          || ar_queue[h].size() != 0) begin
        return 0;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (ring[h][g].size() != 0) return 0;
      end
    end
    return 1;
  endfunction

  task automatic wait_quiet(input string phase);
    longint start;
    start = cycle;
    while (!quiet()) begin
      @(posedge clk);
      if (cycle - start > PHASE_LIMIT) begin
        $display("TEST FAILED: %s hung (watchdog)", phase);
        $fatal(1);
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // drain with one flush per group so every epoch closes, then everything must be back at zero
  task automatic finish_phase(input string phase);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        stimulus[h].push_back(make_ctrl(SEG_FLUSH, g));
      end
    end
    b_hold = '0;
    wait_quiet(phase);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (u_dut.u_wr_pool.host_count_q[h] != 0 || u_dut.u_rd_pool.host_count_q[h] != 0) begin
        fail($sformatf("%s: host %0d trackers left allocated", phase, h));
      end
      if (u_dut.alloc_seq_q[h] != u_dut.retire_seq_q[h]) begin
        fail($sformatf("%s: host %0d sequences differ at rest", phase, h));
      end
    end
    if (u_dut.u_wr_pool.free_count_q != NUM_WR_TRACKERS
        || u_dut.u_rd_pool.free_count_q != NUM_RD_TRACKERS) begin
      fail($sformatf("%s: free lists not full", phase));
    end
    if (tracker_flush_epoch_busy != '0 || tracker_flush_epoch_err != '0) begin
      fail($sformatf("%s: epochs not idle", phase));
    end
    check_line_tables(phase);
    $display("%s done at cycle %0d", phase, cycle);
  endtask

  task automatic check_line_tables(input string phase);
    bit nonzero;
    nonzero = 0;
    if (u_dut.g_host[0].u_line_table.count_q != '0) nonzero = 1;
    if (NUM_HOSTS > 1 && u_dut.g_host[1].u_line_table.count_q != '0) nonzero = 1;
`ifndef GDV_SMALL
    if (u_dut.g_host[2].u_line_table.count_q != '0) nonzero = 1;
    if (u_dut.g_host[3].u_line_table.count_q != '0) nonzero = 1;
`endif
    if (nonzero) begin
      fail($sformatf("%s: line counters left nonzero", phase));
    end
  endtask

  task automatic default_knobs();
    b_hold              = '0;
    b_latency_min       = 1;
    b_latency_max       = 4;
    err_percent         = 5;
    gap_percent         = 10;
    aw_issue_percent    = 90;
    ar_issue_percent    = 80;
    rd_free_percent     = 80;
    reg_release_percent = 60;
    flush_percent       = 60;
    directed            = 0;
  endtask

  // case files
  function automatic string command_syntax(input command_e kind);
    case (kind)
      CMD_SET:                     return "set k n";
      CMD_HOLD:                    return "hold a n";
      CMD_NEW_BASE:                return "new_base n";
      CMD_WRITE:                   return "write h b n n g n";
      CMD_READ:                    return "read h b n n";
      CMD_FLUSH:                   return "flush h g";
      CMD_SYNC:                    return "sync h g";
      CMD_REG_WRITE:               return "reg_write h";
      CMD_REPEAT:                  return "repeat n";
      CMD_END:                     return "end";
      CMD_WAIT:                    return "wait n";
      CMD_WAIT_RETIRED:            return "wait_retired h";
      CMD_FINISH:                  return "finish";
      CMD_EXPECT_WAITING:          return "expect waiting h n";
      CMD_EXPECT_WRITE_TRACKERS:   return "expect write_trackers h c";
      CMD_EXPECT_READ_TRACKERS:    return "expect read_trackers h c";
      CMD_EXPECT_WRITE_POOL_FULL:  return "expect write_pool_full";
      default:                     return "expect merges";
    endcase
  endfunction

  // a star block is drawn at random for each segment
  function automatic bit parse_argument(input string form, input string text, output int value);
    value = 0;
    case (form)
      "a": begin
        if (text == "all") begin
          value = -1;
          return 1'b1;
        end
        return parse_number(text, value) && (value < NUM_HOSTS);
      end
      "h": return parse_number(text, value) && (value < NUM_HOSTS);
      "g": return parse_number(text, value) && (value < NUM_GROUPS);
      "n": return parse_number(text, value);
      "b": begin
        if (text == "*") begin
          value = -1;
          return 1'b1;
        end
        return parse_number(text, value);
      end
      "c": begin
        if (text == "cap") begin
          value = -1;
          return 1'b1;
        end
        return parse_number(text, value);
      end
      "k": begin
        case (text)
          "gap":      value = 0;
          "err":      value = 1;
          "aw_issue": value = 2;
          "ar_issue": value = 3;
          "rd_free":  value = 4;
          default:    return 1'b0;
        endcase
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit parse_line(input string text, input string where, ref command_t script[$]);
    string    words[$];
    command_e kind;
    split_words(text, words);
    if (words.size() == 0) begin
      return 1'b1;
    end
    kind = kind.first();
    repeat (kind.num()) begin
      string    form[$];
      command_t command;
      bit       match;
      int       slot;
      split_words(command_syntax(kind), form);
      command.kind  = kind;
      command.where = where;
      command.arg   = '{default: 0};
      match         = words.size() == form.size();
      slot          = 0;
      for (int i = 0; match && (i < words.size()); i++) begin
        if (form[i].len() > 1) begin
          match = words[i] == form[i];
        end else begin
          match = parse_argument(form[i], words[i], command.arg[slot]);
          slot++;
        end
      end
      if (match) begin
        script.push_back(command);
        return 1'b1;
      end
      kind = kind.next();
    end
    return 1'b0;
  endfunction

  // a repeat block holds no other repeat
  task automatic load_case(input string name, ref command_t script[$], output bit ok);
    string path;
    string lines[$];
    string places[$];
    bit    stated;
    bit    open_loop;
    script.delete();
    path = {case_dir, "/", name, ".case"};
    ok   = read_case(path, lines, places);
    if (!ok) begin
      fail($sformatf("case file %s not found", path));
      return;
    end
    stated    = 1'b0;
    open_loop = 1'b0;
    foreach (lines[i]) begin
      int count;
      count = script.size();
      if (!parse_line(lines[i], places[i], script)) begin
        fail($sformatf("%s: cannot parse '%s'", places[i], lines[i]));
        ok = 1'b0;
      end else if (script.size() > count) begin
        if ((script[$].kind == CMD_REPEAT && open_loop) || (script[$].kind == CMD_END && !open_loop)) begin
          fail($sformatf("%s: unbalanced repeat", places[i]));
          ok = 1'b0;
        end
        if (script[$].kind inside {CMD_REPEAT, CMD_END}) begin
          open_loop = script[$].kind == CMD_REPEAT;
        end
        if (script[$].kind >= CMD_FINISH) begin
          stated = 1'b1;
        end
      end
    end
    if (open_loop) begin
      fail($sformatf("%s: repeat without end", path));
      ok = 1'b0;
    end
    if (!stated) begin
      fail($sformatf("%s states no expected outcome", path));
      ok = 1'b0;
    end
  endtask

  function automatic logic [MEM_ADDR_W-1:0] case_addr(input int block, input int beat);
    if (block < 0) begin
      return base_high | MEM_ADDR_W'($urandom_range(7) << BLOCK_LSB) | MEM_ADDR_W'(beat << BEAT_LSB);
    end
    return base_high | (MEM_ADDR_W'(block + base_offset) << BLOCK_LSB) | MEM_ADDR_W'(beat << BEAT_LSB);
  endfunction

  // a segment line only queues the segment for its host, and the always block presents it
  task automatic run_case(input string name);
    command_t script[$];
    bit       ok;
    int       loop_start;
    int       loop_left;
    int       merges;
    load_case(name, script, ok);
    if (!ok) begin
      return;
    end
    default_knobs();
    base_high   = pick_addr(0, 0);
    base_offset = 0;
    merges      = same_cycle_merges;
    loop_start  = 0;
    loop_left   = 0;
    for (int pc = 0; pc < script.size(); pc++) begin
      command_t command;
      int       arg[6];
      int       h;
      command = script[pc];
      arg     = command.arg;
      h       = arg[0];
      case (command.kind)
        CMD_SET: begin
          case (arg[0])
            0:       gap_percent = arg[1];
            1:       err_percent = arg[1];
            2:       aw_issue_percent = arg[1];
            3:       ar_issue_percent = arg[1];
            default: rd_free_percent = arg[1];
          endcase
        end
        CMD_HOLD: begin
          for (int i = 0; i < NUM_HOSTS; i++) begin
            if ((h < 0) || (h == i)) begin
              b_hold[i] = arg[1] != 0;
            end
          end
        end
        CMD_NEW_BASE: begin
          base_high   = pick_addr(0, 0);
          base_offset = $urandom_range((arg[0] > 0) ? arg[0] - 1 : 0);
        end
        CMD_WRITE: begin
          stimulus[h].push_back(make_mem(SEG_WRITE, case_addr(arg[1], arg[2]), arg[3], arg[4], arg[5] != 0));
        end
        CMD_READ:      stimulus[h].push_back(make_mem(SEG_READ, case_addr(arg[1], arg[2]), arg[3], 0, 1'b1));
        CMD_FLUSH:     stimulus[h].push_back(make_ctrl(SEG_FLUSH, arg[1]));
        CMD_SYNC:      stimulus[h].push_back(make_ctrl(SEG_SYNC, arg[1]));
        CMD_REG_WRITE: stimulus[h].push_back(make_ctrl(SEG_REG_WRITE, 0));
        CMD_REPEAT: begin
          loop_start = pc;
          loop_left  = arg[0];
          if (loop_left == 0) begin
            while (script[pc].kind != CMD_END) begin
              pc++;
            end
          end
        end
        CMD_END: begin
          loop_left--;
          if (loop_left > 0) begin
            pc = loop_start;
          end
        end
        CMD_WAIT: repeat (arg[0]) @(posedge clk);
        CMD_WAIT_RETIRED: begin
          longint start;
          start = cycle;
          while ((stimulus[h].size() != 0) || (outstanding[h].size() != 0)) begin
            @(posedge clk);
            if (cycle - start > longint'(PHASE_LIMIT) * 8) begin
              $display("TEST FAILED: %s hung (watchdog)", command.where);
              $fatal(1);
            end
          end
        end
        CMD_FINISH: finish_phase(command.where);
        CMD_EXPECT_WAITING: begin
          if (stimulus[h].size() != arg[1]) begin
            fail($sformatf("%s: %0d segments of host %0d waiting, expected %0d", command.where,
                           stimulus[h].size(), h, arg[1]));
          end
        end
        CMD_EXPECT_WRITE_TRACKERS: begin
          if (int'(u_dut.u_wr_pool.host_count_q[h]) != ((arg[1] < 0) ? WR_CAP : arg[1])) begin
            fail($sformatf("%s: host %0d holds %0d write trackers", command.where, h,
                           u_dut.u_wr_pool.host_count_q[h]));
          end
        end
        CMD_EXPECT_READ_TRACKERS: begin
          if (int'(u_dut.u_rd_pool.host_count_q[h]) != ((arg[1] < 0) ? RD_CAP : arg[1])) begin
            fail($sformatf("%s: host %0d holds %0d read trackers", command.where, h,
                           u_dut.u_rd_pool.host_count_q[h]));
          end
        end
        CMD_EXPECT_WRITE_POOL_FULL: begin
          int total;
          total = 0;
          for (int i = 0; i < NUM_HOSTS; i++) begin
            int count;
            count = int'(u_dut.u_wr_pool.host_count_q[i]);
            total += count;
            if (count > WR_CAP) fail($sformatf("%s: host %0d over its cap", command.where, i));
            if (count < WR_RESERVE) fail($sformatf("%s: host %0d below its reserve", command.where, i));
          end
          if (total != NUM_WR_TRACKERS) begin
            fail($sformatf("%s: %0d write trackers in use with every host blocked", command.where, total));
          end
          $display("reserve and cap: %0d %0d trackers on hosts 0 and 1", u_dut.u_wr_pool.host_count_q[0],
                   NUM_HOSTS > 1 ? u_dut.u_wr_pool.host_count_q[1] : 0);
        end
        default: begin
          if (same_cycle_merges == merges) begin
            fail($sformatf("%s: no retire met a stage-2 write on its own lines", command.where));
          end
        end
      endcase
    end
  endtask

  // directed cases

  task automatic phase_flush_and_barrier();
    logic [MEM_ADDR_W-1:0] x;
    default_knobs();
    gap_percent = 0;
    err_percent = 20;
    for (int n = 0; n < 200; n++) begin
      x = pick_addr($urandom_range(3), 0);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        stimulus[h].push_back(make_mem(SEG_WRITE, x, 7, 1, 1));
        stimulus[h].push_back(make_ctrl(SEG_FLUSH, 1));
        stimulus[h].push_back(make_mem(SEG_WRITE, x, 7, 1, 1));
        stimulus[h].push_back(make_ctrl(SEG_REG_WRITE, 0));
        stimulus[h].push_back(make_ctrl(SEG_SYNC, 1));
      end
    end
    finish_phase("FLUSH,W and W,REG_WRITE");
  endtask

  // writes still in the aw queue at link-down are dropped, then a new write's b follows
  task automatic phase_link_down();
    default_knobs();
    gap_percent      = 0;
    aw_issue_percent = 0;
    for (int n = 0; n < 6; n++) begin
      stimulus[2%NUM_HOSTS].push_back(make_mem(SEG_WRITE, pick_addr(n, 0), 7, 2 % NUM_GROUPS, 1));
    end
    stimulus[2%NUM_HOSTS].push_back(make_ctrl(SEG_FLUSH, 2 % NUM_GROUPS));
    repeat (30) @(posedge clk);
    host_link_up[2%NUM_HOSTS] <= 1'b0;
    for (int i = 0; i < aw_queue[2%NUM_HOSTS].size(); i++) begin
      writes[aw_queue[2%NUM_HOSTS][i]].drop = 1;
    end
    stimulus[2%NUM_HOSTS].push_back(make_ctrl(SEG_REG_WRITE, 0));
    repeat (3) @(posedge clk);
    host_link_up[2%NUM_HOSTS] <= 1'b1;
    aw_issue_percent = 100;
    stimulus[2%NUM_HOSTS].push_back(make_mem(SEG_WRITE, pick_addr(0, 0), 7, 2 % NUM_GROUPS, 1));
    stimulus[2%NUM_HOSTS].push_back(make_ctrl(SEG_FLUSH, 2 % NUM_GROUPS));
    finish_phase("drop at link-down then a new write");
  endtask

  // a drop retires while another host takes back-to-back b, then the dropping host's next write takes
  // an errored b two cycles after the drop retire
  task automatic phase_drop_beside_b();
    int drop_id;
    int err_id;
    int epoch;
    default_knobs();
    gap_percent = 0;
    err_percent = 0;
    directed    = 1;
    stimulus[1].push_back(make_ctrl(SEG_FLUSH, 1));
    for (int n = 0; n < 3; n++) begin
      stimulus[1].push_back(make_mem(SEG_WRITE, pick_addr(n, 0), 7, 1, 1));
    end
    for (int n = 0; n < 2; n++) begin
      stimulus[0].push_back(make_mem(SEG_WRITE, pick_addr(4 + n, 0), 7, 0, 1));
    end
    while (stimulus[0].size() != 0 || stimulus[1].size() != 0 || expect_aw[0].size() != 0
           || expect_aw[1].size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (aw_queue[0].size() != 2 || aw_queue[1].size() != 3) begin
      fail("drop beside b: writes not all allocated");
    end
    drop_id = aw_queue[0].pop_front();
    err_id = aw_queue[0].pop_front();
    writes[drop_id].drop = 1;
    epoch = writes[err_id].flush_no % NUM_EPOCHS;

    // drop, then host 1 takes two b while host 0 retires the drop
    sched_tracker_drop_valid   <= 1'b1;
    sched_tracker_drop_tracker <= WR_TRK_W'(writes[drop_id].tracker);
    @(posedge clk);
    sched_tracker_drop_valid <= 1'b0;
    for (int n = 0; n < 2; n++) begin
      void'(aw_queue[1].pop_front());
      route_tracker_b_valid <= 1'b1;
      route_tracker_b.host  <= HOST_W'(1);
      route_tracker_b.resp  <= RESP_OKAY;
      @(posedge clk);
    end
    route_tracker_b_valid <= 1'b1;
    route_tracker_b.host  <= HOST_W'(0);
    route_tracker_b.resp  <= RESP_SLVERR;
    @(posedge clk);
    route_tracker_b_valid <= 1'b0;
    repeat (2) @(posedge clk);

    // the errored b is charged to host 0's own group and epoch only
    if (!writes[drop_id].retired || !writes[err_id].retired) begin
      fail("drop beside b: host 0 writes not retired");
    end
    if (tracker_flush_epoch_busy[0][0][epoch] || !tracker_flush_epoch_err[0][0][epoch]) begin
      fail($sformatf(
           "drop beside b: host 0 group 0 epoch %0d busy %b err %b",
           epoch,
           tracker_flush_epoch_busy[0][0][epoch],
           tracker_flush_epoch_err[0][0][epoch]
           ));
    end
    if (tracker_flush_epoch_err[1] != '0) begin
      fail("drop beside b: host 1 epoch flagged");
    end
    directed = 0;
    finish_phase("drop retire beside back-to-back b");
  endtask

  task automatic phase_random();
    default_knobs();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int n = 0; n < RANDOM_SEGMENTS; n++) begin
        stimulus[h].push_back(random_seg(4));
      end
    end
    fork
      begin
        while (!quiet()) begin
          repeat (50) @(posedge clk);
          b_latency_min    = $urandom_range(20, 1);
          b_latency_max    = b_latency_min + $urandom_range(60);
          aw_issue_percent = $urandom_range(100, 20);
          ar_issue_percent = $urandom_range(100, 20);
          gap_percent      = $urandom_range(50);
          b_hold           = NUM_HOSTS'($urandom) & NUM_HOSTS'($urandom);
          if (chance(2) != 0) begin
            int h;
            h = $urandom_range(NUM_HOSTS - 1);
            host_link_up[h] <= 1'b0;
            for (int i = 0; i < aw_queue[h].size(); i++) begin
              writes[aw_queue[h][i]].drop = 1;
            end
            repeat ($urandom_range(4, 1)) @(posedge clk);
            host_link_up[h] <= 1'b1;
          end
        end
      end
    join_none
    finish_phase("random mixed traffic");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);
    if (!$value$plusargs("cases=%s", case_dir)) begin
      case_dir = "dv/tests/cases";
    end

    errors            = 0;
    cycle             = 0;
    same_cycle_merges = 0;
    held_total        = 0;
    held_max          = 0;
    check_enable      = 1'b0;
    b_last            = '0;
    b_last_fail       = '0;
    b_last_persistent = '0;
    grp_err_b_part    = '0;
    grp_err_seen      = '0;
    foreach (wr_by_tracker[i]) wr_by_tracker[i] = -1;
    foreach (rd_by_tracker[i]) rd_by_tracker[i] = -1;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      write_count[h]   = 0;
      retire_count[h]  = 0;
      drops_waiting[h] = 0;
      b_last_window[h] = 0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        flush_count[h][g] = 0;
        flush_done[h][g]  = 0;
      end
    end
    default_knobs();

    rst_n                       = 1'b0;
    host_link_up                = '1;
    ingress_tracker_seg_valid   = '0;
    sched_tracker_aw_afull      = '0;
    sched_tracker_ar_afull      = '0;
    sched_tracker_drop_valid    = 1'b0;
    route_tracker_b_valid       = 1'b0;
    route_tracker_rd_free_valid = '0;
    flush_tracker_epoch_free    = '0;
    regs_tracker_op_afull       = '0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    run_case("tracker_read_behind_stage2_write");
    phase_flush_and_barrier();
    run_case("tracker_fifth_flush_waits");
    run_case("tracker_held_read_queue_full");
    run_case("tracker_read_cap_behind_held_read");
    run_case("tracker_held_read_across_sequence_wrap");
    run_case("tracker_write_reserve_and_cap");
    phase_link_down();
    phase_drop_beside_b();
    phase_random();

    $display("same-cycle retire merges %0d, reads held %0d, most held at once %0d",
             same_cycle_merges, held_total, held_max);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

  initial begin
    #(64'd2_000_000_000);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
