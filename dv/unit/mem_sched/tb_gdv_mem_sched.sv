module tb_gdv_mem_sched;
  import gdv_pkg::*;

  localparam int unsigned ROWS_PER_BLOCK = 1 << (BLOCK_LSB - ROW_LSB);
  localparam int unsigned ROW_BYTES = 1 << ROW_LSB;
  localparam int unsigned FAIR_CYCLES = 100_000;
  localparam int unsigned UTIL_CYCLES = 50_000;
  localparam int unsigned WARMUP_CYCLES = 2_000;
  localparam int unsigned DRAIN_LIMIT = 20_000;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam real FAIR_TOLERANCE = 2.0;
  localparam real UTIL_TARGET = 92.0;
  localparam int unsigned ROW_AHEAD = 8;
  localparam int unsigned SEG_AHEAD = 4;
  localparam int unsigned AR_AHEAD = 4;
  localparam int unsigned MAX_ERRORS = 10;

  typedef struct packed {
    logic    drop;
    aw_seg_t seg;
  } exp_seg_t;

  typedef struct packed {
    logic [HOST_W-1:0]     host;
    logic                  last;
    logic [MEM_DATA_W-1:0] data;
    logic [MEM_STRB_W-1:0] strb;
  } exp_beat_t;

  // dut ports
  logic                                        clk;
  logic                                        rst_n;
  logic    [  NUM_HOSTS-1:0]                   ingress_sched_row_valid;
  wrow_t   [  NUM_HOSTS-1:0]                   ingress_sched_row;
  logic    [  NUM_HOSTS-1:0]                   sched_ingress_row_ready;
  logic                                        tracker_sched_aw_valid;
  aw_seg_t                                     tracker_sched_aw;
  logic    [  NUM_HOSTS-1:0]                   sched_tracker_aw_afull;
  logic                                        tracker_sched_ar_valid;
  ar_seg_t                                     tracker_sched_ar;
  logic    [  NUM_HOSTS-1:0]                   sched_tracker_ar_afull;
  logic                                        sched_tracker_drop_valid;
  logic    [   WR_TRK_W-1:0]                   sched_tracker_drop_tracker;
  logic    [  NUM_HOSTS-1:0]                   tracker_sched_drop_retire;
  logic    [  NUM_HOSTS-1:0][DRR_WEIGHT_W-1:0] regs_sched_weight;
  logic                                        mem_awvalid;
  logic                                        mem_awready;
  logic    [   MEM_ID_W-1:0]                   mem_awid;
  logic    [ MEM_ADDR_W-1:0]                   mem_awaddr;
  logic    [  AXI_LEN_W-1:0]                   mem_awlen;
  logic    [ AXI_SIZE_W-1:0]                   mem_awsize;
  logic    [AXI_BURST_W-1:0]                   mem_awburst;
  logic                                        mem_awuser;
  logic                                        mem_wvalid;
  logic                                        mem_wready;
  logic    [ MEM_DATA_W-1:0]                   mem_wdata;
  logic    [ MEM_STRB_W-1:0]                   mem_wstrb;
  logic                                        mem_wlast;
  logic                                        mem_arvalid;
  logic                                        mem_arready;
  logic    [   MEM_ID_W-1:0]                   mem_arid;
  logic    [ MEM_ADDR_W-1:0]                   mem_araddr;
  logic    [  AXI_LEN_W-1:0]                   mem_arlen;
  logic    [ AXI_SIZE_W-1:0]                   mem_arsize;
  logic    [AXI_BURST_W-1:0]                   mem_arburst;
  logic                                        sched_drain_idle;

  gdv_mem_sched u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ingress_sched_row_valid   (ingress_sched_row_valid),
      .ingress_sched_row         (ingress_sched_row),
      .sched_ingress_row_ready   (sched_ingress_row_ready),
      .tracker_sched_aw_valid    (tracker_sched_aw_valid),
      .tracker_sched_aw          (tracker_sched_aw),
      .sched_tracker_aw_afull    (sched_tracker_aw_afull),
      .tracker_sched_ar_valid    (tracker_sched_ar_valid),
      .tracker_sched_ar          (tracker_sched_ar),
      .sched_tracker_ar_afull    (sched_tracker_ar_afull),
      .sched_tracker_drop_valid  (sched_tracker_drop_valid),
      .sched_tracker_drop_tracker(sched_tracker_drop_tracker),
      .tracker_sched_drop_retire (tracker_sched_drop_retire),
      .regs_sched_weight         (regs_sched_weight),
      .mem_awvalid               (mem_awvalid),
      .mem_awready               (mem_awready),
      .mem_awid                  (mem_awid),
      .mem_awaddr                (mem_awaddr),
      .mem_awlen                 (mem_awlen),
      .mem_awsize                (mem_awsize),
      .mem_awburst               (mem_awburst),
      .mem_awuser                (mem_awuser),
      .mem_wvalid                (mem_wvalid),
      .mem_wready                (mem_wready),
      .mem_wdata                 (mem_wdata),
      .mem_wstrb                 (mem_wstrb),
      .mem_wlast                 (mem_wlast),
      .mem_arvalid               (mem_arvalid),
      .mem_arready               (mem_arready),
      .mem_arid                  (mem_arid),
      .mem_araddr                (mem_araddr),
      .mem_arlen                 (mem_arlen),
      .mem_arsize                (mem_arsize),
      .mem_arburst               (mem_arburst),
      .sched_drain_idle          (sched_drain_idle)
  );

  // phase settings
  int unsigned                 cfg_weight           [      NUM_HOSTS];
  bit          [NUM_HOSTS-1:0] cfg_host_enable;
  bit                          cfg_full_bursts;
  bit                          cfg_writes;
  int unsigned                 cfg_burst_rows;
  int unsigned                 cfg_drop_pct;
  int unsigned                 cfg_beat_gap_pct;
  int unsigned                 cfg_push_stall_pct;
  int unsigned                 cfg_ar_pct;
  int unsigned                 cfg_aw_ready_pct;
  int unsigned                 cfg_w_ready_pct;
  int unsigned                 cfg_ar_ready_pct;
  int unsigned                 cfg_retire_delay_max;
  bit                          gen_enable;
  bit                          measure;

  // model state
  aw_seg_t                     seg_push_q           [      NUM_HOSTS] [$];
  exp_seg_t                    exp_seg_q            [      NUM_HOSTS] [$];
  wrow_t                       row_q                [      NUM_HOSTS] [$];
  wrow_t                       exp_row_q            [      NUM_HOSTS] [$];
  exp_beat_t                   exp_w_q              [              $];
  ar_seg_t                     ar_push_q            [      NUM_HOSTS] [$];
  ar_seg_t                     exp_ar_q             [      NUM_HOSTS] [$];
  longint                      retire_due_q         [      NUM_HOSTS] [$];
  int                          drops_open           [      NUM_HOSTS];
  bit                          half_beat            [      NUM_HOSTS];
  bit                          offer_valid          [      NUM_HOSTS];
  wrow_t                       offer_row            [      NUM_HOSTS];
  int                          wr_host_of           [NUM_WR_TRACKERS];
  int                          rd_host_of           [NUM_RD_TRACKERS];
  bit                          wr_busy              [NUM_WR_TRACKERS];
  bit                          rd_busy              [NUM_RD_TRACKERS];
  int unsigned                 wr_tracker_next;
  int unsigned                 rd_tracker_next;
  int unsigned                 push_start;
  bit                          aw_seen;
  longint                      cycle;

  // statistics
  longint                      stat_w_beats         [      NUM_HOSTS];
  longint                      stat_ar_rows         [      NUM_HOSTS];
  longint                      stat_w_cycles;
  longint                      stat_cycles;
  longint                      stat_drops;
  longint                      stat_aw;
  longint                      stat_ar;

  int                          errors;
  string                       first_error;

  function automatic void fail(input string message);
    if (errors == 0) begin
      first_error = message;
    end
    if (errors < MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
    errors++;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [MEM_DATA_W-1:0] random_data();
    logic [MEM_DATA_W-1:0] data;
    for (int i = 0; i < MEM_DATA_W / 32; i++) begin
      data[i*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic logic [MEM_STRB_W-1:0] random_strb();
    logic [MEM_STRB_W-1:0] strb;
    case ($urandom_range(
        3
    ))
      0: strb = '0;
      1: strb = '1;
      default: begin
        for (int i = 0; i < MEM_STRB_W / 32; i++) begin
          strb[i*32+:32] = $urandom();
        end
      end
    endcase
    return strb;
  endfunction

  // tracker indices stay unique while the segment is queued
  function automatic int alloc_wr_tracker(input int host);
    for (int i = 0; i < NUM_WR_TRACKERS; i++) begin
      int index;
      index = (wr_tracker_next + i) % NUM_WR_TRACKERS;
      if (!wr_busy[index]) begin
        wr_busy[index]    = 1'b1;
        wr_host_of[index] = host;
        wr_tracker_next   = (index + 1) % NUM_WR_TRACKERS;
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int free_wr_trackers();
    int count;
    count = 0;
    for (int i = 0; i < NUM_WR_TRACKERS; i++) begin
      count += int'(!wr_busy[i]);
    end
    return count;
  endfunction

  // one host burst of rows starting at row offset first_row, split at the block boundary
  function automatic void gen_burst(input int host, input int first_row, input int rows,
                                    input bit drop, input bit full_strb);
    logic [MEM_ADDR_W-1:0] block_addr;
    int                    seg_rows   [2];
    int                    seg_count;
    bit                    persistent;
    int                    row;

    block_addr = MEM_ADDR_W'({$urandom(), $urandom()});
    block_addr[BLOCK_LSB-1:0] = '0;
    persistent = 1'($urandom_range(1));
    seg_rows[0] = (rows < ROWS_PER_BLOCK - first_row) ? rows : ROWS_PER_BLOCK - first_row;
    seg_rows[1] = rows - seg_rows[0];
    seg_count = (seg_rows[1] != 0) ? 2 : 1;

    for (int s = 0; s < seg_count; s++) begin
      aw_seg_t seg;
      seg.host       = HOST_W'(host);
      seg.addr       = block_addr + MEM_ADDR_W'(s * ROWS_PER_BLOCK * ROW_BYTES);
      seg.addr       = seg.addr + ((s == 0) ? MEM_ADDR_W'(first_row * ROW_BYTES) : '0);
      seg.rows       = SEG_ROW_W'(seg_rows[s] - 1);
      seg.persistent = persistent;
      seg.burst_last = (s == seg_count - 1);
      seg.tracker    = WR_TRK_W'(alloc_wr_tracker(host));
      seg_push_q[host].push_back(seg);
      exp_seg_q[host].push_back('{drop: drop, seg: seg});
    end

    row = 0;
    for (int s = 0; s < seg_count; s++) begin
      for (int r = 0; r < seg_rows[s]; r++) begin
        wrow_t w;
        w.data       = random_data();
        w.strb       = full_strb ? '1 : random_strb();
        w.seg_last   = (r == seg_rows[s] - 1);
        w.burst_last = (row == rows - 1);
        w.drop       = drop && w.burst_last;
        row_q[host].push_back(w);
        exp_row_q[host].push_back(w);
        row++;
      end
    end
  endfunction

  function automatic void gen_random_burst(input int host);
    int first_row;
    int rows;
    if (free_wr_trackers() < 2) begin
      return;
    end
    if (cfg_full_bursts) begin
      gen_burst(host, 0, cfg_burst_rows, 1'b0, 1'b1);
    end else begin
      first_row = $urandom_range(ROWS_PER_BLOCK - 1);
      rows      = $urandom_range(ROWS_PER_BLOCK, 1);
      gen_burst(host, first_row, rows, chance(cfg_drop_pct), 1'b0);
    end
  endfunction

  function automatic void gen_read(input int host);
    ar_seg_t seg;
    int      tracker;
    tracker = -1;
    for (int i = 0; i < NUM_RD_TRACKERS && tracker < 0; i++) begin
      if (!rd_busy[(rd_tracker_next+i)%NUM_RD_TRACKERS]) begin
        tracker = (rd_tracker_next + i) % NUM_RD_TRACKERS;
      end
    end
    if (tracker < 0) begin
      return;
    end
    rd_busy[tracker]      = 1'b1;
    rd_host_of[tracker]   = host;
    rd_tracker_next       = (tracker + 1) % NUM_RD_TRACKERS;
    seg.host              = HOST_W'(host);
    seg.addr              = MEM_ADDR_W'({$urandom(), $urandom()});
    seg.addr[ROW_LSB-1:0] = '0;
    seg.rows              = SEG_ROW_W'($urandom_range(ROWS_PER_BLOCK - 1));
    seg.tracker           = RD_TRK_W'(tracker);
    ar_push_q[host].push_back(seg);
    exp_ar_q[host].push_back(seg);
  endfunction

  // scoreboard
  function automatic void check_aw();
    int       host;
    exp_seg_t expected;
    host = int'(mem_awid);
    if (host >= NUM_HOSTS) begin
      fail($sformatf("awid %0d is not a host", mem_awid));
      return;
    end
    if (drops_open[host] != 0) begin
      fail($sformatf("host %0d aw issued with %0d drops not retired", host, drops_open[host]));
    end
    if (exp_seg_q[host].size() == 0) begin
      fail($sformatf("host %0d aw with no segment queued", host));
      return;
    end
    expected = exp_seg_q[host].pop_front();
    wr_busy[expected.seg.tracker] = 1'b0;
    if (expected.drop) begin
      fail($sformatf(
           "host %0d tracker %0d of a dropped burst went to memory", host, expected.seg.tracker));
    end
    if (mem_awaddr != expected.seg.addr || mem_awlen != AXI_LEN_W'(expected.seg.rows)
        || mem_awuser != expected.seg.persistent || mem_awsize != MEM_AXI_SIZE
        || mem_awburst != AXI_BURST_INCR) begin
      fail($sformatf(
           "host %0d aw addr %h len %0d user %0d, expected tracker %0d addr %h len %0d user %0d",
           host,
           mem_awaddr,
           mem_awlen,
           mem_awuser,
           expected.seg.tracker,
           expected.seg.addr,
           expected.seg.rows,
           expected.seg.persistent
           ));
    end
    for (int r = 0; r <= int'(expected.seg.rows); r++) begin
      wrow_t row;
      if (exp_row_q[host].size() == 0) begin
        fail($sformatf("host %0d model has no row left", host));
        return;
      end
      row = exp_row_q[host].pop_front();
      exp_w_q.push_back('{host: HOST_W'(host), last: (r == int'(expected.seg.rows)),
                        data: row.data, strb: row.strb});
    end
    stat_aw++;
  endfunction

  function automatic void check_w();
    exp_beat_t expected;
    if (exp_w_q.size() == 0) begin
      fail("w beat with no aw issued ahead of it");
      return;
    end
    expected = exp_w_q.pop_front();
    if (mem_wdata != expected.data || mem_wstrb != expected.strb || mem_wlast != expected.last) begin
      fail($sformatf(
           "w beat of host %0d differs (last %0d, expected %0d)",
           expected.host,
           mem_wlast,
           expected.last
           ));
    end
    if (measure) begin
      stat_w_beats[expected.host]++;
    end
  endfunction

  function automatic void check_ar();
    int      host;
    ar_seg_t expected;
    host = rd_host_of[int'(mem_arid)];
    if (exp_ar_q[host].size() == 0) begin
      fail($sformatf("ar id %0d with nothing queued for host %0d", mem_arid, host));
      return;
    end
    expected = exp_ar_q[host].pop_front();
    rd_busy[expected.tracker] = 1'b0;
    if (measure) begin
      stat_ar_rows[host] += longint'(expected.rows) + 1;
    end
    if (mem_arid != MEM_ID_W'(expected.tracker) || mem_araddr != expected.addr
        || mem_arlen != AXI_LEN_W'(expected.rows) || mem_arsize != MEM_AXI_SIZE
        || mem_arburst != AXI_BURST_INCR) begin
      fail($sformatf(
           "host %0d ar id %0d addr %h len %0d, expected id %0d addr %h len %0d",
           host,
           mem_arid,
           mem_araddr,
           mem_arlen,
           expected.tracker,
           expected.addr,
           expected.rows
           ));
    end
    stat_ar++;
  endfunction

  function automatic void check_drop();
    int       host;
    exp_seg_t expected;
    host = wr_host_of[int'(sched_tracker_drop_tracker)];
    if (exp_seg_q[host].size() == 0) begin
      fail($sformatf("drop of tracker %0d with nothing queued", sched_tracker_drop_tracker));
      return;
    end
    expected = exp_seg_q[host].pop_front();
    wr_busy[expected.seg.tracker] = 1'b0;
    if (!expected.drop || expected.seg.tracker != sched_tracker_drop_tracker) begin
      fail($sformatf(
           "host %0d drop of tracker %0d, expected tracker %0d (drop %0d)",
           host,
           sched_tracker_drop_tracker,
           expected.seg.tracker,
           expected.drop
           ));
    end
    for (int r = 0; r <= int'(expected.seg.rows); r++) begin
      if (exp_row_q[host].size() != 0) begin
        void'(exp_row_q[host].pop_front());
      end
    end
    drops_open[host]++;
    retire_due_q[host].push_back(cycle + 1 + longint'($urandom_range(cfg_retire_delay_max)));
    stat_drops++;
  endfunction

  function automatic void clear_model();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      seg_push_q[h].delete();
      exp_seg_q[h].delete();
      row_q[h].delete();
      exp_row_q[h].delete();
      ar_push_q[h].delete();
      exp_ar_q[h].delete();
      retire_due_q[h].delete();
      drops_open[h]  = 0;
      half_beat[h]   = 1'b0;
      offer_valid[h] = 1'b0;
    end
    exp_w_q.delete();
    aw_seen = 1'b0;
    for (int i = 0; i < NUM_WR_TRACKERS; i++) begin
      wr_busy[i] = 1'b0;
    end
    for (int i = 0; i < NUM_RD_TRACKERS; i++) begin
      rd_busy[i] = 1'b0;
    end
  endfunction

  function automatic bit model_idle();
    bit idle;
    idle = (exp_w_q.size() == 0);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      idle &= (exp_seg_q[h].size() == 0) && (exp_ar_q[h].size() == 0)
            && (retire_due_q[h].size() == 0);
    end
    return idle;
  endfunction

  // clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // per-cycle model, sampled before the edge and driven after it
  always @(posedge clk) begin
    aw_seg_t                 aw_push;
    logic                    aw_push_valid;
    ar_seg_t                 ar_push;
    logic                    ar_push_valid;
    logic    [NUM_HOSTS-1:0] retire;

    cycle++;
    if (!rst_n) begin
      clear_model();
      tracker_sched_aw_valid    <= 1'b0;
      tracker_sched_ar_valid    <= 1'b0;
      tracker_sched_drop_retire <= '0;
      ingress_sched_row_valid   <= '0;
      mem_awready               <= 1'b0;
      mem_wready                <= 1'b0;
      mem_arready               <= 1'b0;
    end else begin
      // handshakes seen this cycle
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (ingress_sched_row_valid[h] && sched_ingress_row_ready[h]) begin
          offer_valid[h] = 1'b0;
        end
      end

      if (mem_awvalid && !aw_seen) begin
        check_aw();
        aw_seen = 1'b1;
      end
      if (mem_awvalid && mem_awready) begin
        aw_seen = 1'b0;
      end

      if (mem_wvalid && mem_wready) begin
        check_w();
      end
      if (measure) begin
        stat_cycles++;
        stat_w_cycles += longint'(mem_wvalid && mem_wready);
      end

      if (mem_arvalid && mem_arready) begin
        check_ar();
      end

      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (tracker_sched_drop_retire[h]) begin
          drops_open[h]--;
        end
      end
      if (sched_tracker_drop_valid) begin
        check_drop();
      end

      // new traffic
      if (gen_enable) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (cfg_writes && cfg_host_enable[h] && row_q[h].size() < ROW_AHEAD
              && seg_push_q[h].size() < SEG_AHEAD) begin
            gen_random_burst(h);
          end
        end
        if (chance(cfg_ar_pct)) begin
          int host;
          host = $urandom_range(NUM_HOSTS - 1);
          if (cfg_host_enable[host] && ar_push_q[host].size() < AR_AHEAD) begin
            gen_read(host);
          end
        end
      end

      // ingress packs two 256-bit beats into a row
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (row_q[h].size() != 0 && !chance(cfg_beat_gap_pct)) begin
          if (!half_beat[h]) begin
            half_beat[h] = 1'b1;
          end else if (!offer_valid[h]) begin
            offer_valid[h] = 1'b1;
            offer_row[h]   = row_q[h].pop_front();
            half_beat[h]   = 1'b0;
          end
        end
      end

      // tracker pushes, one aw and one ar per cycle
      aw_push       = '0;
      aw_push_valid = 1'b0;
      ar_push       = '0;
      ar_push_valid = 1'b0;
      push_start    = (push_start + 1) % NUM_HOSTS;
      for (int i = 0; i < NUM_HOSTS; i++) begin
        int h;
        h = (push_start + i) % NUM_HOSTS;
        if (!aw_push_valid && seg_push_q[h].size() != 0 && !sched_tracker_aw_afull[h] && !chance(
                cfg_push_stall_pct
            )) begin
          aw_push       = seg_push_q[h].pop_front();
          aw_push_valid = 1'b1;
        end
        if (!ar_push_valid && ar_push_q[h].size() != 0 && !sched_tracker_ar_afull[h] && !chance(
                cfg_push_stall_pct
            )) begin
          ar_push       = ar_push_q[h].pop_front();
          ar_push_valid = 1'b1;
        end
      end

      // drop retires
      for (int h = 0; h < NUM_HOSTS; h++) begin
        retire[h] = 1'b0;
        if (retire_due_q[h].size() != 0 && retire_due_q[h][0] <= cycle) begin
          void'(retire_due_q[h].pop_front());
          retire[h] = 1'b1;
        end
      end

      for (int h = 0; h < NUM_HOSTS; h++) begin
        ingress_sched_row_valid[h] <= offer_valid[h];
        ingress_sched_row[h]       <= offer_row[h];
      end
      tracker_sched_aw_valid    <= aw_push_valid;
      tracker_sched_aw          <= aw_push;
      tracker_sched_ar_valid    <= ar_push_valid;
      tracker_sched_ar          <= ar_push;
      tracker_sched_drop_retire <= retire;
      mem_awready               <= chance(cfg_aw_ready_pct);
      mem_wready                <= chance(cfg_w_ready_pct);
      mem_arready               <= chance(cfg_ar_ready_pct);
    end
  end

  // phase control
  task automatic apply_reset();
    clear_counts();
    gen_enable <= 1'b0;
    measure    <= 1'b0;
    rst_n      <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic set_defaults();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      cfg_weight[h] = 1;
    end
    cfg_host_enable      = '1;
    cfg_writes           = 1'b1;
    cfg_burst_rows       = ROWS_PER_BLOCK;
    cfg_full_bursts      = 1'b1;
    cfg_drop_pct         = 0;
    cfg_beat_gap_pct     = 0;
    cfg_push_stall_pct   = 0;
    cfg_ar_pct           = 0;
    cfg_aw_ready_pct     = 100;
    cfg_w_ready_pct      = 100;
    cfg_ar_ready_pct     = 100;
    cfg_retire_delay_max = 20;
  endtask

  task automatic apply_weights();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      regs_sched_weight[h] <= DRR_WEIGHT_W'(cfg_weight[h]);
    end
    @(posedge clk);
  endtask

  task automatic clear_stats();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      stat_w_beats[h] = 0;
      stat_ar_rows[h] = 0;
    end
    stat_w_cycles = 0;
    stat_cycles   = 0;
  endtask

  task automatic clear_counts();
    stat_aw    = 0;
    stat_ar    = 0;
    stat_drops = 0;
  endtask

  task automatic drain(input string name);
    int waited;
    gen_enable <= 1'b0;
    waited = 0;
    while (!model_idle() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (!model_idle()) begin
      fail($sformatf("%s: traffic left after %0d cycles of drain", name, DRAIN_LIMIT));
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (exp_row_q[h].size() != 0 || drops_open[h] != 0) begin
        fail($sformatf(
             "%s: host %0d has %0d rows and %0d drops left",
             name,
             h,
             exp_row_q[h].size(),
             drops_open[h]
             ));
      end
    end
  endtask

  task automatic run_measured(input int unsigned cycles);
    gen_enable <= 1'b1;
    repeat (WARMUP_CYCLES) @(posedge clk);
    clear_stats();
    measure <= 1'b1;
    repeat (cycles) @(posedge clk);
    measure <= 1'b0;
    @(posedge clk);
  endtask

  // aligned bursts of the given size from every host, memory always ready
  task automatic test_utilization(input int unsigned rows, input real target);
    real   utilization;
    string label;
    apply_reset();
    set_defaults();
    cfg_burst_rows = rows;
    label = $sformatf("utilization, %0d-byte bursts", rows * ROW_BYTES);
    apply_weights();
    run_measured(UTIL_CYCLES);
    utilization = 100.0 * real'(stat_w_cycles) / real'(stat_cycles);
    $display("%s: memory W busy %0.2f%% of %0d cycles (target %0.0f%%)", label, utilization,
             stat_cycles, target);
    if (utilization < target) begin
      fail($sformatf("%s: W busy %0.2f%%, below %0.0f%%", label, utilization, target));
    end
    drain(label);
  endtask

  function automatic void set_weights(input int unsigned w0, input int unsigned w1,
                                      input int unsigned w2, input int unsigned w3);
    int unsigned weights[4];
    weights = '{w0, w1, w2, w3};
    for (int h = 0; h < NUM_HOSTS; h++) begin
      cfg_weight[h] = weights[h%4];
    end
  endfunction

  function automatic string weight_label();
    string label;
    label = "";
    for (int h = 0; h < NUM_HOSTS; h++) begin
      label = {label, (h == 0) ? "" : ":", $sformatf("%0d", cfg_weight[h])};
    end
    return label;
  endfunction

  // byte shares against weight / sum of weights, weight 0 counting as 1
  function automatic void check_shares(input string label, input longint rows[NUM_HOSTS]);
    longint      total_rows;
    int unsigned total_weight;
    total_rows   = 0;
    total_weight = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      total_rows += rows[h];
      total_weight += (cfg_weight[h] == 0) ? 1 : cfg_weight[h];
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      real share;
      real target;
      share  = 100.0 * real'(rows[h]) / real'(total_rows);
      target = 100.0 * real'((cfg_weight[h] == 0) ? 1 : cfg_weight[h]) / real'(total_weight);
      $display("%s: host %0d moved %0d bytes, share %0.2f%% (target %0.2f%%)", label, h,
               rows[h] * ROW_BYTES, share, target);
      if (share < target - FAIR_TOLERANCE || share > target + FAIR_TOLERANCE) begin
        fail($sformatf("%s: host %0d share %0.2f%%, target %0.2f%%", label, h, share, target));
      end
    end
  endfunction

  // rows offered at the full host rate
  task automatic test_fairness(input int unsigned w0, input int unsigned w1, input int unsigned w2,
                               input int unsigned w3, input int unsigned w_ready_pct);
    string label;
    apply_reset();
    set_defaults();
    set_weights(w0, w1, w2, w3);
    cfg_w_ready_pct = w_ready_pct;
    label = $sformatf("fairness %s, wready %0d%%", weight_label(), w_ready_pct);
    apply_weights();
    run_measured(FAIR_CYCLES);
    check_shares(label, stat_w_beats);
    drain(label);
  endtask

  task automatic test_read_fairness(input int unsigned w0, input int unsigned w1,
                                    input int unsigned w2, input int unsigned w3);
    string label;
    apply_reset();
    set_defaults();
    set_weights(w0, w1, w2, w3);
    cfg_writes       = 1'b0;
    cfg_ar_pct       = 100;
    cfg_ar_ready_pct = 30;
    label            = $sformatf("read fairness %s", weight_label());
    apply_weights();
    run_measured(FAIR_CYCLES);
    check_shares(label, stat_ar_rows);
    drain(label);
  endtask

  task automatic test_backpressure();
    apply_reset();
    set_defaults();
    cfg_full_bursts  = 1'b0;
    cfg_ar_pct       = 40;
    cfg_aw_ready_pct = 30;
    cfg_w_ready_pct  = 50;
    cfg_ar_ready_pct = 40;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      cfg_weight[h] = $urandom_range(15);
    end
    apply_weights();
    gen_enable <= 1'b1;
    repeat (20_000) @(posedge clk);
    drain("backpressure");
    $display("backpressure: %0d aw, %0d ar issued", stat_aw, stat_ar);
  endtask

  // a dropped burst in the middle of a host's writes, with a late retire
  task automatic test_drop();
    apply_reset();
    set_defaults();
    cfg_retire_delay_max = 0;
    apply_weights();

    gen_burst(0, 1, 2, 1'b0, 1'b0);
    gen_burst(0, 2, 4, 1'b1, 1'b0);
    gen_burst(0, 0, 4, 1'b0, 1'b0);
    gen_burst(1, 3, 3, 1'b1, 1'b0);
    gen_burst(1, 0, 1, 1'b0, 1'b0);
    cfg_retire_delay_max = 300;
    repeat (1_000) @(posedge clk);
    drain("drop directed");

    // aw pushed late, after the rows of the dropped burst
    cfg_push_stall_pct   = 95;
    cfg_retire_delay_max = 50;
    for (int i = 0; i < 40; i++) begin
      int host;
      host = $urandom_range(NUM_HOSTS - 1);
      gen_burst(host, $urandom_range(ROWS_PER_BLOCK - 1), $urandom_range(ROWS_PER_BLOCK, 1), chance(
                50), 1'b0);
    end
    drain("drop late aw");
    if (stat_drops < 3) begin
      fail("drop test reported too few drops");
    end
    $display("drop: %0d segments dropped, %0d issued", stat_drops, stat_aw);
  endtask

  task automatic test_random(input int unsigned rounds);
    longint total_aw;
    longint total_ar;
    longint total_drops;
    total_aw    = 0;
    total_ar    = 0;
    total_drops = 0;
    for (int round = 0; round < rounds; round++) begin
      apply_reset();
      set_defaults();
      cfg_full_bursts      = chance(20);
      cfg_drop_pct         = $urandom_range(20);
      cfg_beat_gap_pct     = $urandom_range(50);
      cfg_push_stall_pct   = $urandom_range(60);
      cfg_ar_pct           = $urandom_range(80);
      cfg_aw_ready_pct     = $urandom_range(100, 10);
      cfg_w_ready_pct      = $urandom_range(100, 10);
      cfg_ar_ready_pct     = $urandom_range(100, 10);
      cfg_retire_delay_max = $urandom_range(200);
      cfg_host_enable      = NUM_HOSTS'($urandom_range((1 << NUM_HOSTS) - 1, 1));
      for (int h = 0; h < NUM_HOSTS; h++) begin
        cfg_weight[h] = $urandom_range(15);
      end
      apply_weights();
      gen_enable <= 1'b1;
      repeat (10_000) @(posedge clk);
      drain($sformatf("random round %0d", round));
      $display("random round %0d: cycle %0d, %0d aw, %0d ar, %0d drops, %0d errors", round, cycle,
               stat_aw, stat_ar, stat_drops, errors);
      total_aw += stat_aw;
      total_ar += stat_ar;
      total_drops += stat_drops;
    end
    $display("random: %0d aw, %0d ar, %0d drops in %0d rounds", total_aw, total_ar, total_drops,
             rounds);
  endtask

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);

    errors          = 0;
    cycle           = 0;
    wr_tracker_next = 0;
    rd_tracker_next = 0;
    push_start      = 0;
    clear_counts();

    // reset needs an edge, as the flops may start in any state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    gen_enable = 1'b0;
    measure    = 1'b0;
    set_defaults();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      regs_sched_weight[h] = DRR_WEIGHT_W'(1);
    end

    test_utilization(ROWS_PER_BLOCK, UTIL_TARGET);
    test_utilization(1, UTIL_TARGET);
    test_fairness(1, 1, 1, 1, 100);
    test_fairness(4, 2, 1, 1, 100);
    test_fairness(4, 2, 1, 1, 50);
    test_fairness(8, 4, 2, 1, 60);
    test_read_fairness(4, 2, 1, 1);
    test_backpressure();
    test_drop();
    test_random(10);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

endmodule
