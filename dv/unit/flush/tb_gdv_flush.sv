module tb_gdv_flush;
  import gdv_pkg::*;

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned CYCLE_LIMIT = 3_000_000;
  localparam int unsigned HEAD_LIMIT = 5_000;
  localparam int unsigned DRAIN_LIMIT = 200_000;
  localparam int unsigned RECORD_LATENCY = 3;
  localparam int unsigned RESPONSE_LATENCY = 3;
  localparam int unsigned GRP_REG_W = 5;

  typedef enum int {
    ITEM_WRITE,
    ITEM_OP
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    int         host;
    int         group;
    flush_op_t  op;
  } item_t;

  typedef enum int {
    PICK_OLDEST,
    PICK_NEWEST,
    PICK_RANDOM
  } pick_e;

  typedef struct {
    int    host;
    int    group;
    bit    err;
    pick_e pick;
  } retire_t;

  typedef struct {
    logic [FLUSH_SEQ_W-1:0] seq;
    bit                     sync;
    logic [FLUSH_TAG_W-1:0] tag;
    logic [RD_SLOT_W-1:0]   slot;
    bit                     stale;
    int                     epoch;
  } entry_t;

  typedef struct {
    logic [FLUSH_SEQ_W-1:0] seq;
    logic [FLUSH_TAG_W-1:0] tag;
    bit                     err;
    logic [RD_SLOT_W-1:0]   slot;
    bit                     stale;
    logic [COALESCE_W-1:0]  coalesce;
    longint                 cycle;
  } done_t;

  typedef struct {
    logic [FLUSH_SEQ_W-1:0] seq;
    logic [FLUSH_TAG_W-1:0] tag;
    bit                     err;
    logic [HOST_ADDR_W-1:0] addr;
    longint                 cycle;
  } record_t;

  // dut ports
  logic                                                        clk;
  logic                                                        rst_n;
  logic        [NUM_HOSTS-1:0]                                 host_link_up;
  logic                                                        tracker_flush_op_valid;
  flush_op_t                                                   tracker_flush_op;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 tracker_flush_grp_err_set;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_tracker_epoch_free;
  logic        [NUM_HOSTS-1:0]                                 flush_route_rsp_valid;
  reg_rsp_t    [NUM_HOSTS-1:0]                                 flush_route_rsp;
  grp_state_t  [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_regs_grp_state;
  logic        [NUM_HOSTS-1:0]                                 flush_outbound_rec_valid;
  record_req_t [NUM_HOSTS-1:0]                                 flush_outbound_rec;
  logic        [NUM_HOSTS-1:0]                                 outbound_flush_rec_ready;

  gdv_flush u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_link_up             (host_link_up),
      .tracker_flush_op_valid   (tracker_flush_op_valid),
      .tracker_flush_op         (tracker_flush_op),
      .tracker_flush_epoch_busy (tracker_flush_epoch_busy),
      .tracker_flush_epoch_err  (tracker_flush_epoch_err),
      .tracker_flush_grp_err_set(tracker_flush_grp_err_set),
      .flush_tracker_epoch_free (flush_tracker_epoch_free),
      .flush_route_rsp_valid    (flush_route_rsp_valid),
      .flush_route_rsp          (flush_route_rsp),
      .flush_regs_grp_state     (flush_regs_grp_state),
      .flush_outbound_rec_valid (flush_outbound_rec_valid),
      .flush_outbound_rec       (flush_outbound_rec),
      .outbound_flush_rec_ready (outbound_flush_rec_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // test state
  longint cycle;
  int errors;
  string first_error;
  string case_name;

  // stimulus
  item_t stream_q[$];
  retire_t retire_q[$];
  bit link_ctrl[NUM_HOSTS];
  int ready_percent[NUM_HOSTS];
  bit random_traffic;
  int random_items;

  // tracker stand-in
  int trk_count[NUM_HOSTS][NUM_GROUPS][NUM_EPOCHS];
  bit trk_err[NUM_HOSTS][NUM_GROUPS][NUM_EPOCHS];
  int trk_current[NUM_HOSTS][NUM_GROUPS];
  int trk_pending[NUM_HOSTS][NUM_GROUPS];
  int trk_writes[NUM_HOSTS][NUM_GROUPS][$];

  // contract model
  entry_t m_ring[NUM_HOSTS][NUM_GROUPS][$];
  logic [FLUSH_SEQ_W-1:0] m_seq_next[NUM_HOSTS][NUM_GROUPS];
  logic [FLUSH_SEQ_W-1:0] m_seq_done[NUM_HOSTS][NUM_GROUPS];
  bit m_grp_err[NUM_HOSTS][NUM_GROUPS];
  bit m_clear_pending[NUM_HOSTS][NUM_GROUPS];
  logic [FLUSH_SEQ_W-1:0] m_clear_seq[NUM_HOSTS][NUM_GROUPS];
  bit m_err_after_clear[NUM_HOSTS][NUM_GROUPS];
  logic [HOST_ADDR_W-1:0] m_record_addr[NUM_HOSTS][NUM_GROUPS];
  logic [HOST_ADDR_W-1:0] m_record_addr_old[NUM_HOSTS][NUM_GROUPS];
  logic [COALESCE_W-1:0] m_coalesce[NUM_HOSTS][NUM_GROUPS];
  done_t m_unreported[NUM_HOSTS][NUM_GROUPS][$];
  int m_err_quiet[NUM_HOSTS][NUM_GROUPS];
  int head_wait[NUM_HOSTS][NUM_GROUPS];
  bit m_was_empty[NUM_HOSTS][NUM_GROUPS];

  // observed results for directed checks
  done_t log_done[NUM_HOSTS][NUM_GROUPS][$];
  record_t log_record[NUM_HOSTS][NUM_GROUPS][$];
  done_t log_response[NUM_HOSTS][NUM_GROUPS][$];
  longint busy_fall[NUM_HOSTS][NUM_GROUPS];
  int record_latency_max;
  int response_latency_max;
  bit measure_latency;

  // one cycle of history
  logic op_valid_d1;
  flush_op_t op_d1;
  logic op_valid_d2;
  flush_op_t op_d2;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] busy_d1;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] err_d1;
  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0] set_d1;
  logic [NUM_HOSTS-1:0] link_d1;

  task automatic fail(input string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    $display("ERROR cycle %0d [%s]: %s", cycle, case_name, message);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // stimulus helpers
  task automatic push_write(input int h, input int g);
    item_t item;
    item.kind  = ITEM_WRITE;
    item.host  = h;
    item.group = g;
    item.op    = '0;
    stream_q.push_back(item);
  endtask

  task automatic push_op(input int h, input int g, input seg_op_e kind, input logic [15:0] tag,
                         input logic [REG_OFFSET_W-1:0] offset, input logic [31:0] wdata,
                         input bit stale);
    item_t item;
    item.kind          = ITEM_OP;
    item.host          = h;
    item.group         = g;
    item.op            = '0;
    item.op.host       = HOST_W'(h);
    item.op.op         = kind;
    item.op.group      = GROUP_W'(g);
    item.op.tag        = tag;
    item.op.rd_slot    = RD_SLOT_W'($urandom);
    item.op.reg_offset = offset;
    item.op.reg_wdata  = wdata;
    item.op.stale      = stale;
    stream_q.push_back(item);
  endtask

  task automatic push_flush(input int h, input int g, input logic [15:0] tag);
    push_op(h, g, SEG_FLUSH, tag, HREG_FLUSH_REQ, {14'd0, 2'(g), tag}, 1'b0);
  endtask

  task automatic push_sync(input int h, input int g);
    push_op(h, g, SEG_SYNC, '0, HREG_FLUSH_SYNC + REG_OFFSET_W'(4 * g), '0, 1'b0);
  endtask

  task automatic push_grp_write(input int h, input int g, input logic [REG_OFFSET_W-1:0] reg_offset,
                                input logic [31:0] wdata);
    push_op(h, g, SEG_GRP_WRITE, '0,
            HREG_GRP_BASE + REG_OFFSET_W'(HREG_GRP_STRIDE * g) + reg_offset, wdata, 1'b0);
  endtask

  task automatic push_clear(input int h, input int g);
    push_grp_write(h, g, HREG_GRP_ERR, 32'h1);
  endtask

  // ops still on their way from a host whose link falls become stale
  task automatic link_down(input int h);
    link_ctrl[h] = 1'b0;
    foreach (stream_q[i]) begin
      if ((stream_q[i].host == h) && (stream_q[i].kind == ITEM_OP)) begin
        stream_q[i].op.stale = 1'b1;
      end
    end
  endtask

  task automatic retire(input int h, input int g, input bit err, input pick_e pick = PICK_OLDEST);
    retire_t r;
    r.host  = h;
    r.group = g;
    r.err   = err;
    r.pick  = pick;
    retire_q.push_back(r);
  endtask

  // drive one cycle of stimulus
  task automatic drive();
    logic    [NUM_HOSTS-1:0][NUM_GROUPS-1:0] set;
    retire_t                                 now_q[$];

    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int e = 0; e < NUM_EPOCHS; e++) begin
          tracker_flush_epoch_busy[h][g][e] = trk_count[h][g][e] != 0;
          tracker_flush_epoch_err[h][g][e]  = trk_err[h][g][e];
        end
      end
      host_link_up[h]             = link_ctrl[h];
      outbound_flush_rec_ready[h] = chance(ready_percent[h]);
    end

    // Retires come first and take effect on busy and err from the next cycle. A write counted in this
    // cycle is not yet seen busy, so it can only retire from the next cycle on, as at the ordering point.
    set   = '0;
    now_q = retire_q;
    retire_q.delete();
    foreach (now_q[i]) begin
      int h;
      int g;
      int pick;
      int e;
      h = now_q[i].host;
      g = now_q[i].group;
      if (trk_writes[h][g].size() == 0) begin
        continue;
      end
      case (now_q[i].pick)
        PICK_NEWEST: pick = trk_writes[h][g].size() - 1;
        PICK_RANDOM: pick = $urandom_range(trk_writes[h][g].size() - 1);
        default:     pick = 0;
      endcase
      e = trk_writes[h][g][pick];
      trk_writes[h][g].delete(pick);
      trk_count[h][g][e]--;
      if (now_q[i].err) begin
        trk_err[h][g][e] = 1'b1;
        set[h][g]        = 1'b1;
      end
      if (trk_count[h][g][e] == 0) begin
        busy_fall[h][g] = cycle + 1;
      end
    end

    // one stream item a cycle, held while its group has four flushes pending
    tracker_flush_op_valid = 1'b0;
    tracker_flush_op       = flush_op_t'($urandom);
    if (stream_q.size() > 0) begin
      item_t item;
      int    h;
      int    g;
      item = stream_q[0];
      h    = item.host;
      g    = item.group;
      if (trk_pending[h][g] < NUM_EPOCHS) begin
        void'(stream_q.pop_front());
        if (item.kind == ITEM_WRITE) begin
          trk_count[h][g][trk_current[h][g]]++;
          trk_writes[h][g].push_back(trk_current[h][g]);
        end else begin
          tracker_flush_op_valid = 1'b1;
          tracker_flush_op       = item.op;
          if (item.op.op inside {SEG_FLUSH, SEG_SYNC}) begin
            tracker_flush_op.epoch = EPOCH_W'(trk_current[h][g]);
            trk_current[h][g]      = (trk_current[h][g] + 1) % NUM_EPOCHS;
            trk_pending[h][g]++;
          end
        end
      end
    end
    tracker_flush_grp_err_set = set;
  endtask

  // contract model, one cycle behind the dut outputs
  task automatic model_complete(input int h, input int g, ref done_t syncs[NUM_GROUPS],
                                ref bit sync_seen[NUM_GROUPS]);
    entry_t head;
    bit     at_head;
    bit     err;
    bit     stale;
    done_t  done;

    if (m_ring[h][g].size() == 0) begin
      fail($sformatf("epoch free on host %0d group %0d with no flush pending", h, g));
      return;
    end
    head = m_ring[h][g].pop_front();
    if (busy_d1[h][g][head.epoch]) begin
      fail($sformatf(
           "flush %0d of host %0d group %0d completed while its epoch was busy", head.seq, h, g));
    end

    at_head = m_clear_pending[h][g] && (m_clear_seq[h][g] == head.seq);
    err     = err_d1[h][g][head.epoch] || (at_head ? m_err_after_clear[h][g] : m_grp_err[h][g]);
    if (at_head) begin
      m_grp_err[h][g]         = m_err_after_clear[h][g];
      m_clear_pending[h][g]   = 1'b0;
      m_err_after_clear[h][g] = 1'b0;
      m_err_quiet[h][g]       = 0;
    end
    stale            = head.stale || !link_d1[h];
    m_seq_done[h][g] = head.seq;

    done.seq         = head.seq;
    done.tag         = head.tag;
    done.err         = err;
    done.slot        = head.slot;
    done.stale       = stale;
    done.coalesce    = m_coalesce[h][g];
    done.cycle       = cycle - 1;
    log_done[h][g].push_back(done);

    if (!stale && head.sync) begin
      syncs[g]     = done;
      sync_seen[g] = 1'b1;
    end else if (!stale) begin
      m_unreported[h][g].push_back(done);
    end
    head_wait[h][g] = 0;
  endtask

  // the ring counts as empty when it was empty at the start of the cycle
  task automatic model_apply_if_empty(input int h, input int g);
    if (m_clear_pending[h][g] && m_was_empty[h][g]) begin
      m_grp_err[h][g]         = m_err_after_clear[h][g];
      m_clear_pending[h][g]   = 1'b0;
      m_err_after_clear[h][g] = 1'b0;
      m_err_quiet[h][g]       = 0;
    end
  endtask

  task automatic model_op(input flush_op_t op);
    int                     h;
    int                     g;
    bit                     stale;
    entry_t                 entry;
    logic   [GRP_REG_W-1:0] reg_offset;

    h     = int'(op.host);
    g     = int'(op.group);
    stale = op.stale || !link_d1[h];

    if (op.op inside {SEG_FLUSH, SEG_SYNC}) begin
      m_seq_next[h][g]++;
      entry.seq   = m_seq_next[h][g];
      entry.sync  = op.op == SEG_SYNC;
      entry.tag   = op.tag;
      entry.slot  = op.rd_slot;
      entry.stale = stale;
      entry.epoch = int'(op.epoch);
      m_ring[h][g].push_back(entry);
      return;
    end
    if ((op.op != SEG_GRP_WRITE) || stale) begin
      return;
    end

    reg_offset = op.reg_offset[GRP_REG_W-1:0];
    m_record_addr_old[h][g] = m_record_addr[h][g];
    if (reg_offset == HREG_GRP_RECORD_LO[GRP_REG_W-1:0]) begin
      m_record_addr[h][g][31:0] = {op.reg_wdata[31:4], 4'h0};
    end else if (reg_offset == HREG_GRP_RECORD_HI[GRP_REG_W-1:0]) begin
      m_record_addr[h][g][63:32] = op.reg_wdata;
    end else if (reg_offset == HREG_GRP_COALESCE[GRP_REG_W-1:0]) begin
      m_coalesce[h][g] = op.reg_wdata[COALESCE_W-1:0];
    end else if ((reg_offset == HREG_GRP_ERR[GRP_REG_W-1:0]) && op.reg_wdata[0]) begin
      m_err_quiet[h][g] = 0;
      if (m_was_empty[h][g]) begin
        m_grp_err[h][g]       = 1'b0;
        m_clear_pending[h][g] = 1'b0;
      end else if (!m_clear_pending[h][g]) begin
        m_clear_pending[h][g]   = 1'b1;
        m_clear_seq[h][g]       = m_seq_next[h][g] + 1'b1;
        m_err_after_clear[h][g] = 1'b0;
      end else if (m_clear_seq[h][g] == m_seq_next[h][g] + 1'b1) begin
        m_err_after_clear[h][g] = 1'b0;
      end
    end
  endtask

  task automatic check_response(input int h, input done_t syncs[NUM_GROUPS],
                                input bit sync_seen[NUM_GROUPS]);
    int count;
    int g;
    count = 0;
    foreach (sync_seen[i]) begin
      count += int'(sync_seen[i]);
    end
    if (count > 1) begin
      fail($sformatf("host %0d answered %0d flush_sync reads in one cycle", h, count));
    end
    if (!link_ctrl[h]) begin
      if (flush_route_rsp_valid[h]) begin
        fail($sformatf("flush_sync data for host %0d while its link is down", h));
      end
      return;
    end
    if (flush_route_rsp_valid[h] != (count == 1)) begin
      fail($sformatf(
           "host %0d flush_sync data valid %0b, expected %0d answers",
           h,
           flush_route_rsp_valid[h],
           count
           ));
      return;
    end
    if (!flush_route_rsp_valid[h]) begin
      return;
    end
    g = int'(flush_route_rsp[h].lane);
    if ((g >= NUM_GROUPS) || !sync_seen[g]) begin
      fail($sformatf("host %0d flush_sync data in lane %0d of no completed read", h, g));
      return;
    end
    if ((flush_route_rsp[h].data[15:0] != syncs[g].seq)
        || (flush_route_rsp[h].data[23:16] != (syncs[g].err ? FLUSH_ERROR : FLUSH_OK))
        || (flush_route_rsp[h].data[31:24] != 8'h00)
        || (flush_route_rsp[h].slot != syncs[g].slot)
        || (flush_route_rsp[h].resp != RESP_OKAY)
        || flush_route_rsp[h].stale) begin
      fail($sformatf(
           "host %0d group %0d flush_sync data %h slot %0d, expected seq %0d err %0b slot %0d",
           h,
           g,
           flush_route_rsp[h].data,
           flush_route_rsp[h].slot,
           syncs[g].seq,
           syncs[g].err,
           syncs[g].slot
           ));
    end
    log_response[h][g].push_back(syncs[g]);
    if (measure_latency) begin
      int latency;
      latency = int'(cycle - busy_fall[h][g]);
      if (latency > response_latency_max) begin
        response_latency_max = latency;
      end
    end
  endtask

  task automatic check_record(input int h);
    record_req_t rec;
    int          g;
    bit          found;
    bit          opened;
    done_t       first;
    record_t     logged;

    rec = flush_outbound_rec[h];
    g   = int'(rec.group);
    if (g >= NUM_GROUPS) begin
      fail($sformatf("record of host %0d for group %0d", h, g));
      return;
    end
    found = 1'b0;
    foreach (m_unreported[h][g][i]) begin
      if (m_unreported[h][g][i].seq == rec.seq) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf(
           "record of host %0d group %0d for sequence %0d, which is not waiting", h, g, rec.seq));
      return;
    end
    opened = 1'b0;
    while (1) begin
      done_t done;
      done = m_unreported[h][g].pop_front();

      // every flush of a batch completes by its closing cycle
      if (!opened) begin
        first  = done;
        opened = 1'b1;
      end else if (done.cycle > first.cycle + longint'(first.coalesce)) begin
        fail($sformatf(
             "record of host %0d group %0d sequence %0d covers flush %0d, %0d cycles after flush %0d opened the batch with coalescing %0d",
             h,
             g,
             rec.seq,
             done.seq,
             done.cycle - first.cycle,
             first.seq,
             first.coalesce
             ));
      end
      if ((done.err ? FLUSH_ERROR : FLUSH_OK) != rec.status) begin
        fail($sformatf(
             "record of host %0d group %0d sequence %0d has status %0d, flush %0d was %s",
             h,
             g,
             rec.seq,
             rec.status,
             done.seq,
             done.err ? "error" : "success"
             ));
      end
      if (done.seq == rec.seq) begin
        if (done.tag != rec.tag) begin
          fail($sformatf(
               "record of host %0d group %0d sequence %0d tag %h, expected %h",
               h,
               g,
               rec.seq,
               rec.tag,
               done.tag
               ));
        end
        break;
      end
    end
    // the address is taken when the request is loaded, so a write just before may not show
    if ((rec.addr != m_record_addr[h][g]) && (rec.addr != m_record_addr_old[h][g])) begin
      fail($sformatf(
           "record of host %0d group %0d to %h, expected %h", h, g, rec.addr, m_record_addr[h][g]));
    end
    logged.seq   = rec.seq;
    logged.tag   = rec.tag;
    logged.err   = rec.status == FLUSH_ERROR;
    logged.addr  = rec.addr;
    logged.cycle = cycle;
    log_record[h][g].push_back(logged);
  endtask

  task automatic check_state();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        grp_state_t state;
        state = flush_regs_grp_state[h][g];
        if ((state.seq_next != m_seq_next[h][g]) || (state.seq_done != m_seq_done[h][g])) begin
          fail($sformatf(
               "host %0d group %0d sequence %0d/%0d, expected %0d/%0d",
               h,
               g,
               state.seq_next,
               state.seq_done,
               m_seq_next[h][g],
               m_seq_done[h][g]
               ));
        end
        if ((state.record_addr != m_record_addr[h][g]) || (state.coalesce != m_coalesce[h][g])) begin
          fail($sformatf(
               "host %0d group %0d record %h coalesce %0d, expected %h %0d",
               h,
               g,
               state.record_addr,
               state.coalesce,
               m_record_addr[h][g],
               m_coalesce[h][g]
               ));
        end
        // a clear applied on an empty ring may land a cycle later in the dut
        if ((m_err_quiet[h][g] >= 2) && !m_clear_pending[h][g]
            && (state.err != m_grp_err[h][g])) begin
          fail($sformatf(
               "host %0d group %0d grp_err %0b, expected %0b", h, g, state.err, m_grp_err[h][g]));
        end
      end
    end
  endtask

  int trace_host;
  int trace_group;

  task automatic trace(input int h, input int g);
    if ((h != trace_host) || (g != trace_group)) begin
      return;
    end
    $display(
        "%0d h%0d g%0d free %0b op %0b/%s set %0b link %0b | model ring %0d next %0d done %0d err %0b pend %0b seq %0d eac %0b | dut next %0d done %0d err %0b",
        cycle, h, g, flush_tracker_epoch_free[h][g],
        op_valid_d2 && (int'(op_d2.host) == h) && (int'(op_d2.group) == g), op_d2.op.name(),
        set_d1[h][g], link_d1[h], m_ring[h][g].size(), m_seq_next[h][g], m_seq_done[h][g],
        m_grp_err[h][g], m_clear_pending[h][g], m_clear_seq[h][g], m_err_after_clear[h][g],
        flush_regs_grp_state[h][g].seq_next, flush_regs_grp_state[h][g].seq_done,
        flush_regs_grp_state[h][g].err);
  endtask

  task automatic observe();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        m_was_empty[h][g] = m_ring[h][g].size() == 0;
      end
    end

    for (int h = 0; h < NUM_HOSTS; h++) begin
      done_t syncs[NUM_GROUPS];
      bit    sync_seen[NUM_GROUPS];
      foreach (sync_seen[g]) begin
        sync_seen[g] = 1'b0;
      end

      // completions of the previous cycle
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (flush_tracker_epoch_free[h][g]) begin
          model_complete(h, g, syncs, sync_seen);
        end
      end
      check_response(h, syncs, sync_seen);
    end

    // tracker stand-in frees the epoch
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (flush_tracker_epoch_free[h][g]) begin
          int head_epoch;
          head_epoch = (trk_current[h][g] - trk_pending[h][g] + NUM_EPOCHS) % NUM_EPOCHS;
          trk_err[h][g][head_epoch] = 1'b0;
          trk_pending[h][g]--;
          if (trk_pending[h][g] < 0) begin
            fail($sformatf("host %0d group %0d released more epochs than it had", h, g));
            trk_pending[h][g] = 0;
          end
        end
      end
    end

    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        model_apply_if_empty(h, g);
      end
    end

    // the op the dut took in the previous cycle
    if (op_valid_d2) begin
      model_op(op_d2);
    end

    // error sets and link of the previous cycle
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (set_d1[h][g]) begin
          m_grp_err[h][g]   = 1'b1;
          m_err_quiet[h][g] = 0;
          if (m_clear_pending[h][g]) begin
            m_err_after_clear[h][g] = 1'b1;
          end
        end
        if (!link_d1[h]) begin
          foreach (m_ring[h][g][i]) begin
            m_ring[h][g][i].stale = 1'b1;
          end
          m_unreported[h][g].delete();
          m_record_addr[h][g] = '0;
          m_coalesce[h][g]    = '0;
        end
        if (m_err_quiet[h][g] < 1000) begin
          m_err_quiet[h][g]++;
        end
      end
    end

    // records taken this cycle
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (flush_outbound_rec_valid[h] && outbound_flush_rec_ready[h] && host_link_up[h]) begin
        check_record(h);
        if (measure_latency) begin
          int latency;
          latency = int'(cycle - busy_fall[h][int'(flush_outbound_rec[h].group)]);
          if (latency > record_latency_max) begin
            record_latency_max = latency;
          end
        end
      end
    end

    check_state();
    if (trace_host >= 0) begin
      trace(trace_host, trace_group);
    end

    // a head that could complete must not wait for ever
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if ((m_ring[h][g].size() > 0) && !tracker_flush_epoch_busy[h][g][m_ring[h][g][0].epoch]) begin
          head_wait[h][g]++;
          if (head_wait[h][g] == HEAD_LIMIT) begin
            fail($sformatf(
                 "host %0d group %0d flush %0d ready for %0d cycles",
                 h,
                 g,
                 m_ring[h][g][0].seq,
                 HEAD_LIMIT
                 ));
          end
        end else begin
          head_wait[h][g] = 0;
        end
      end
    end
  endtask

  task automatic random_stimulus();
    int h;
    int g;
    int pick;
    if (random_items > 0 && stream_q.size() < 4) begin
      random_items--;
      h    = $urandom_range(NUM_HOSTS - 1);
      g    = $urandom_range(NUM_GROUPS - 1);
      pick = $urandom_range(99);
      if (!link_ctrl[h]) begin
        if (chance(20)) begin
          push_op(h, g, SEG_FLUSH, 16'($urandom), HREG_FLUSH_REQ, '0, 1'b1);
        end
      end else if (pick < 55) begin
        push_write(h, g);
      end else if (pick < 75) begin
        push_flush(h, g, 16'($urandom));
      end else if (pick < 85) begin
        push_sync(h, g);
      end else if (pick < 92) begin
        push_clear(h, g);
      end else if (pick < 96) begin
        push_grp_write(h, g, HREG_GRP_COALESCE, chance(50) ? 0 : $urandom_range(12));
      end else if (pick < 97) begin
        push_op(h, g, SEG_FLUSH, 16'($urandom), HREG_FLUSH_REQ, '0, 1'b1);
      end else begin
        push_grp_write(h, g, HREG_GRP_ERR, 32'h0);
      end
    end

    // memory b for a random write now and then
    for (int i = 0; i < 2; i++) begin
      if (chance(45)) begin
        retire_t r;
        r.host  = $urandom_range(NUM_HOSTS - 1);
        r.group = $urandom_range(NUM_GROUPS - 1);
        r.err   = chance(3);
        r.pick  = PICK_RANDOM;
        retire_q.push_back(r);
      end
    end

    // short link-downs
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (link_ctrl[host] && ($urandom_range(2999) == 0)) begin
        link_down(host);
      end else if (!link_ctrl[host] && chance(15)) begin
        link_ctrl[host] = 1'b1;
        for (int group = 0; group < NUM_GROUPS; group++) begin
          push_grp_write(host, group, HREG_GRP_RECORD_LO, 32'h1000_0000 + 32'(group * 16));
          push_grp_write(host, group, HREG_GRP_RECORD_HI, 32'(host + 1));
        end
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > longint'(CYCLE_LIMIT)) begin
      $display("TEST FAILED: cycle limit reached in %s", case_name);
      $fatal(1);
    end
    if (random_traffic) begin
      random_stimulus();
    end
    drive();
    #1;
    observe();

    op_valid_d2 = op_valid_d1;
    op_d2       = op_d1;
    op_valid_d1 = tracker_flush_op_valid;
    op_d1       = tracker_flush_op;
    busy_d1     = tracker_flush_epoch_busy;
    err_d1      = tracker_flush_epoch_err;
    set_d1      = tracker_flush_grp_err_set;
    link_d1     = host_link_up;
  endtask

  task automatic cycles(input int n);
    repeat (n) step();
  endtask

  function automatic bit quiet();
    if ((stream_q.size() > 0) || (retire_q.size() > 0) || op_valid_d1 || op_valid_d2) begin
      return 1'b0;
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (flush_outbound_rec_valid[h]) begin
        return 1'b0;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if ((m_ring[h][g].size() > 0) || (m_unreported[h][g].size() > 0)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // retire every write and wait until every answer is out
  task automatic drain();
    int waited;
    waited = 0;
    while (!quiet()) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if ((trk_writes[h][g].size() > 0) && chance(30)) begin
            retire(h, g, 1'b0);
          end
        end
      end
      step();
      waited++;
      if (waited > DRAIN_LIMIT) begin
        fail("drain did not finish");
        return;
      end
    end
    cycles(4);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    stream_q.delete();
    retire_q.delete();
    random_traffic  = 1'b0;
    measure_latency = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      link_ctrl[h]     = 1'b1;
      ready_percent[h] = 100;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int e = 0; e < NUM_EPOCHS; e++) begin
          trk_count[h][g][e] = 0;
          trk_err[h][g][e]   = 1'b0;
        end
        trk_current[h][g] = 0;
        trk_pending[h][g] = 0;
        trk_writes[h][g].delete();
        m_ring[h][g].delete();
        m_seq_next[h][g]        = '0;
        m_seq_done[h][g]        = '0;
        m_grp_err[h][g]         = 1'b0;
        m_clear_pending[h][g]   = 1'b0;
        m_clear_seq[h][g]       = '0;
        m_err_after_clear[h][g] = 1'b0;
        m_record_addr[h][g]     = '0;
        m_record_addr_old[h][g] = '0;
        m_coalesce[h][g]        = '0;
        m_unreported[h][g].delete();
        m_err_quiet[h][g] = 0;
        head_wait[h][g]   = 0;
        log_done[h][g].delete();
        log_record[h][g].delete();
        log_response[h][g].delete();
        busy_fall[h][g] = 0;
      end
    end
    tracker_flush_op_valid    = 1'b0;
    tracker_flush_op          = '0;
    tracker_flush_grp_err_set = '0;
    tracker_flush_epoch_busy  = '0;
    tracker_flush_epoch_err   = '0;
    host_link_up              = '1;
    outbound_flush_rec_ready  = '0;
    op_valid_d1               = 1'b0;
    op_valid_d2               = 1'b0;
    op_d1                     = '0;
    op_d2                     = '0;
    busy_d1                   = '0;
    err_d1                    = '0;
    set_d1                    = '0;
    link_d1                   = '1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step();
  endtask

  task automatic program_group(input int h, input int g, input logic [COALESCE_W-1:0] coalesce);
    push_grp_write(h, g, HREG_GRP_RECORD_LO, 32'h8000_0000 + 32'(h * 256 + g * 16));
    push_grp_write(h, g, HREG_GRP_RECORD_HI, 32'h0000_00a0 + 32'(h));
    push_grp_write(h, g, HREG_GRP_COALESCE, 32'(coalesce));
  endtask

  task automatic start_case(input string name);
    case_name = name;
    reset_all();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        program_group(h, g, '0);
      end
    end
    cycles(2 * NUM_HOSTS * NUM_GROUPS * 3 + 4);
  endtask

  // directed checks on the logs
  task automatic expect_done(input int h, input int g, input int index, input int seq,
                             input bit err);
    if (index >= log_done[h][g].size()) begin
      fail($sformatf("flush %0d of host %0d group %0d never completed", seq, h, g));
    end else if ((log_done[h][g][index].seq != 16'(seq)) || (log_done[h][g][index].err != err)) begin
      fail($sformatf(
           "completion %0d of host %0d group %0d: sequence %0d err %0b, expected %0d %0b",
           index,
           h,
           g,
           log_done[h][g][index].seq,
           log_done[h][g][index].err,
           seq,
           err
           ));
    end
  endtask

  task automatic expect_record(input int h, input int g, input int index, input int seq,
                               input bit err);
    if (index >= log_record[h][g].size()) begin
      fail($sformatf("record %0d of host %0d group %0d missing (sequence %0d)", index, h, g, seq));
    end else if ((log_record[h][g][index].seq != 16'(seq)) || (log_record[h][g][index].err != err)) begin
      fail($sformatf(
           "record %0d of host %0d group %0d: sequence %0d err %0b, expected %0d %0b",
           index,
           h,
           g,
           log_record[h][g][index].seq,
           log_record[h][g][index].err,
           seq,
           err
           ));
    end
  endtask

  task automatic expect_count(input string what, input int got, input int expected);
    if (got != expected) begin
      fail($sformatf("%s: %0d, expected %0d", what, got, expected));
    end
  endtask

  // directed cases
  task automatic case_empty_behind_busy();
    start_case("empty flush behind an unfinished one");
    push_write(0, 1);
    push_flush(0, 1, 16'h2a);
    push_flush(0, 1, 16'h2b);
    cycles(30);
    expect_count("completions before the write retires", log_done[0][1].size(), 0);
    retire(0, 1, 1'b0);
    drain();
    expect_done(0, 1, 0, 1, 1'b0);
    expect_done(0, 1, 1, 2, 1'b0);
    expect_record(0, 1, 0, 1, 1'b0);
    expect_record(0, 1, 1, 2, 1'b0);
  endtask

  task automatic case_full_ring();
    start_case("full ring of four");
    for (int i = 0; i < 5; i++) begin
      push_write(2, 3);
      push_flush(2, 3, 16'(i));
    end
    cycles(30);
    expect_count("flushes held by the full ring", trk_pending[2][3], NUM_EPOCHS);
    expect_count("completions with every epoch busy", log_done[2][3].size(), 0);
    drain();
    expect_count("completions", log_done[2][3].size(), 5);
    for (int i = 0; i < 5; i++) begin
      expect_done(2, 3, i, i + 1, 1'b0);
    end
  endtask

  task automatic case_error_after_next_drained();
    start_case("error in epoch n after epoch n+1 drained");
    push_write(1, 0);
    push_flush(1, 0, 16'h10);
    push_write(1, 0);
    push_flush(1, 0, 16'h11);
    cycles(10);
    retire(1, 0, 1'b0, PICK_NEWEST);
    cycles(10);
    expect_count("completions before epoch n drains", log_done[1][0].size(), 0);
    retire(1, 0, 1'b1);
    drain();
    expect_done(1, 0, 0, 1, 1'b1);
    expect_done(1, 0, 1, 2, 1'b1);
    expect_record(1, 0, 0, 1, 1'b1);
    expect_record(1, 0, 1, 2, 1'b1);
  endtask

  // grp_err set, flush 5 pending, clear recorded with 6, write x fails in epoch 6
  task automatic case_deferred_clear();
    start_case("deferred clear");
    for (int i = 0; i < 4; i++) begin
      push_flush(0, 2, 16'(i));
    end
    push_write(0, 2);
    cycles(12);
    retire(0, 2, 1'b1);
    cycles(4);
    push_write(0, 2);
    push_flush(0, 2, 16'h5);
    push_clear(0, 2);
    push_write(0, 2);
    push_flush(0, 2, 16'h6);
    push_flush(0, 2, 16'h7);
    cycles(10);
    retire(0, 2, 1'b1, PICK_NEWEST);
    cycles(4);
    retire(0, 2, 1'b0);
    drain();
    expect_done(0, 2, 4, 5, 1'b1);
    expect_done(0, 2, 5, 6, 1'b1);
    expect_done(0, 2, 6, 7, 1'b1);
    expect_count("grp_err after flush 7", int'(flush_regs_grp_state[0][2].err), 1);
  endtask

  task automatic case_clear_idle();
    start_case("clear with nothing pending");
    push_write(3, 1);
    cycles(3);
    retire(3, 1, 1'b1);
    cycles(4);
    push_flush(3, 1, 16'h1);
    drain();
    push_clear(3, 1);
    cycles(6);
    expect_count("grp_err after the clear", int'(flush_regs_grp_state[3][1].err), 0);
    push_flush(3, 1, 16'h2);
    drain();
    expect_done(3, 1, 0, 1, 1'b1);
    expect_done(3, 1, 1, 2, 1'b0);
  endtask

  task automatic case_set_and_clear_together();
    start_case("error set and clear in one cycle");
    push_write(1, 1);
    push_clear(1, 1);
    cycles(2);
    retire(1, 1, 1'b1);
    cycles(6);
    push_flush(1, 1, 16'h1);
    drain();
    expect_done(1, 1, 0, 1, 1'b1);
    expect_count("grp_err after set and clear", int'(flush_regs_grp_state[1][1].err), 1);
  endtask

  task automatic case_coalescing();
    start_case("coalescing with a status change");
    push_grp_write(0, 0, HREG_GRP_COALESCE, 32'd12);
    cycles(4);
    for (int i = 0; i < 3; i++) begin
      push_write(0, 0);
      push_flush(0, 0, 16'(i));
    end
    push_write(0, 0);
    push_flush(0, 0, 16'h3);
    cycles(12);
    retire(0, 0, 1'b0);
    cycles(3);
    retire(0, 0, 1'b0);
    cycles(3);
    retire(0, 0, 1'b0);
    cycles(3);
    retire(0, 0, 1'b1);
    drain();
    expect_count("records", log_record[0][0].size(), 2);
    expect_record(0, 0, 0, 3, 1'b0);
    expect_record(0, 0, 1, 4, 1'b1);
    if (log_record[0][0].size() == 2) begin
      // the status change closes the first batch before its timer runs out
      if (log_record[0][0][0].cycle > log_done[0][0][3].cycle + 3) begin
        fail("status change did not close the batch");
      end
      if (log_record[0][0][1].cycle != log_done[0][0][3].cycle + 12 + 2) begin
        fail($sformatf(
             "second record at %0d, batch opened at %0d",
             log_record[0][0][1].cycle,
             log_done[0][0][3].cycle
             ));
      end
    end
  endtask

  task automatic case_coalescing_window();
    longint first;
    start_case("coalescing window");
    push_grp_write(1, 2, HREG_GRP_COALESCE, 32'd10);
    for (int i = 0; i < 4; i++) begin
      push_write(1, 2);
      push_flush(1, 2, 16'(i));
    end
    cycles(12);
    retire(1, 2, 1'b0);
    cycles(4);
    retire(1, 2, 1'b0);
    cycles(6);
    retire(1, 2, 1'b0);
    cycles(3);
    retire(1, 2, 1'b0);
    drain();
    first = log_done[1][2][0].cycle;
    expect_count("records", log_record[1][2].size(), 2);
    expect_record(1, 2, 0, 3, 1'b0);
    expect_record(1, 2, 1, 4, 1'b0);
    if ((log_done[1][2][2].cycle > first + 10) || (log_done[1][2][3].cycle <= first + 10)) begin
      fail("window case mistimed");
    end
  endtask

  task automatic case_sync_interleaved();
    start_case("flush_sync interleaved with flush_req");
    push_write(2, 0);
    push_flush(2, 0, 16'h1);
    push_sync(2, 0);
    push_write(2, 0);
    push_sync(2, 0);
    push_flush(2, 0, 16'h4);
    push_sync(2, 1);
    push_sync(2, 2);
    push_sync(2, 3);
    cycles(10);
    retire(2, 0, 1'b0);
    cycles(5);
    retire(2, 0, 1'b1);
    drain();
    expect_count("records", log_record[2][0].size(), 2);
    expect_count("responses", log_response[2][0].size(), 2);
    expect_count("responses of other groups",
                 log_response[2][1].size() + log_response[2][2].size() + log_response[2][3].size(),
                 3);
    expect_done(2, 0, 1, 2, 1'b0);
    expect_done(2, 0, 2, 3, 1'b1);
    expect_done(2, 0, 3, 4, 1'b1);
  endtask

  task automatic case_link_down();
    start_case("link-down with pending flushes and syncs");
    push_write(3, 0);
    push_flush(3, 0, 16'h1);
    push_sync(3, 0);
    push_write(3, 2);
    push_sync(3, 2);
    push_flush(3, 2, 16'h2);
    push_write(1, 0);
    push_flush(1, 0, 16'h9);
    push_grp_write(3, 3, HREG_GRP_COALESCE, 32'd50);
    push_write(3, 3);
    push_flush(3, 3, 16'h3);
    cycles(12);
    retire(3, 3, 1'b0);
    cycles(6);
    link_down(3);
    push_op(3, 0, SEG_FLUSH, 16'h7, HREG_FLUSH_REQ, '0, 1'b1);
    cycles(2);
    retire(3, 0, 1'b1);
    retire(3, 2, 1'b0);
    cycles(5);
    link_ctrl[3] = 1'b1;
    cycles(2);
    expect_count("record address after link-down", int'(flush_regs_grp_state[3][0].record_addr), 0);
    expect_count("coalesce after link-down", int'(flush_regs_grp_state[3][3].coalesce), 0);
    program_group(3, 0, '0);
    push_flush(3, 0, 16'h8);
    drain();
    expect_count("records of host 3 group 0", log_record[3][0].size(), 1);
    expect_count("records of host 3 group 2", log_record[3][2].size(), 0);
    expect_count("records of host 3 group 3", log_record[3][3].size(), 0);
    expect_count("responses of host 3", log_response[3][0].size() + log_response[3][2].size(), 0);
    expect_count("records of host 1", log_record[1][0].size(), 1);
    expect_record(3, 0, 0, 4, 1'b1);
    expect_count("sequence after link-down", int'(flush_regs_grp_state[3][0].seq_done), 4);
  endtask

  task automatic case_backpressure();
    start_case("outbound backpressure");
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ready_percent[h] = 0;
    end
    for (int i = 0; i < 6; i++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        push_write(0, g);
        push_flush(0, g, 16'(16 * g + i));
      end
    end
    for (int i = 0; i < 60; i++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (chance(40)) begin
          retire(0, g, chance(30));
        end
      end
      step();
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ready_percent[h] = 20;
    end
    drain();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      expect_count($sformatf("completions of group %0d", g), log_done[0][g].size(), 6);
    end
  endtask

  // flushes completing while earlier records wait must not share a record
  task automatic case_no_coalescing_while_held();
    start_case("no coalescing while a record waits");
    ready_percent[0] = 0;
    push_write(0, 0);
    for (int i = 0; i < 6; i++) begin
      push_flush(0, 0, 16'(i));
    end
    cycles(10);
    retire(0, 0, 1'b0);
    cycles(20);
    ready_percent[0] = 100;
    drain();
    expect_count("records", log_record[0][0].size(), 6);
    for (int i = 0; i < 6; i++) begin
      expect_record(0, 0, i, i + 1, 1'b0);
    end

    // the same with the port ready now and then
    ready_percent[1] = 30;
    push_write(1, 1);
    for (int i = 0; i < 6; i++) begin
      push_flush(1, 1, 16'(i));
    end
    cycles(10);
    retire(1, 1, 1'b0);
    drain();
    expect_count("records with a slow port", log_record[1][1].size(), 6);
    for (int i = 0; i < 6; i++) begin
      expect_record(1, 1, i, i + 1, 1'b0);
    end

    // a window that closes while the record waits takes no later flush
    ready_percent[2] = 0;
    push_grp_write(2, 2, HREG_GRP_COALESCE, 32'd2);
    push_flush(2, 2, 16'h0);
    cycles(8);
    push_flush(2, 2, 16'h1);
    push_flush(2, 2, 16'h2);
    push_flush(2, 2, 16'h3);
    cycles(6);
    push_flush(2, 2, 16'h4);
    cycles(5);
    push_flush(2, 2, 16'h5);
    cycles(20);
    ready_percent[2] = 100;
    drain();
    expect_count("records after a held window", log_record[2][2].size(), 4);
    expect_record(2, 2, 0, 1, 1'b0);
    expect_record(2, 2, 1, 4, 1'b0);
    expect_record(2, 2, 2, 5, 1'b0);
    expect_record(2, 2, 3, 6, 1'b0);
  endtask

  // the record of flush 1 waits while flush 2 fails and a clear lets flush 3 succeed
  task automatic case_status_change_while_held();
    start_case("status change while the record is held");
    ready_percent[0] = 0;
    push_flush(0, 3, 16'h1);
    push_write(0, 3);
    push_write(0, 3);
    push_flush(0, 3, 16'h2);
    cycles(10);
    retire(0, 3, 1'b1);
    cycles(3);
    push_clear(0, 3);
    push_flush(0, 3, 16'h3);
    push_write(0, 3);
    push_flush(0, 3, 16'h4);
    cycles(8);
    retire(0, 3, 1'b0);
    cycles(4);
    retire(0, 3, 1'b1);
    cycles(20);

    // flush 1 waits at the port, flush 2 in the group, flush 3 in the batch
    expect_count("completions while the records are held", log_done[0][3].size(), 3);
    ready_percent[0] = 100;
    drain();
    expect_count("records", log_record[0][3].size(), 4);
    expect_record(0, 3, 0, 1, 1'b0);
    expect_record(0, 3, 1, 2, 1'b1);
    expect_record(0, 3, 2, 3, 1'b0);
    expect_record(0, 3, 3, 4, 1'b1);
  endtask

  // clear applied at a stale flush, write dropped after the clear, new driver flushes
  task automatic case_drop_after_clear();
    start_case("drop after a recorded clear");
    push_write(2, 2);
    push_flush(2, 2, 16'h1);
    push_clear(2, 2);
    push_write(2, 2);
    cycles(10);
    link_down(2);
    push_op(2, 2, SEG_FLUSH, 16'h2, HREG_FLUSH_REQ, '0, 1'b1);
    cycles(3);
    retire(2, 2, 1'b0);
    cycles(2);
    retire(2, 2, 1'b1);
    cycles(2);
    link_ctrl[2] = 1'b1;
    program_group(2, 2, '0);
    push_flush(2, 2, 16'h3);
    drain();
    expect_done(2, 2, 2, 3, 1'b1);
    expect_record(2, 2, 0, 3, 1'b1);
  endtask

  // drop at link-down, the new driver clears while the stale flush is pending
  task automatic case_drop_then_clear();
    start_case("drop then clear by the new driver");
    push_write(1, 3);
    push_flush(1, 3, 16'h1);
    push_write(1, 3);
    cycles(10);
    link_down(1);
    cycles(2);
    retire(1, 3, 1'b1, PICK_NEWEST);
    cycles(2);
    link_ctrl[1] = 1'b1;
    program_group(1, 3, '0);
    push_clear(1, 3);
    cycles(12);
    retire(1, 3, 1'b0);
    push_flush(1, 3, 16'h2);
    drain();
    expect_done(1, 3, 1, 2, 1'b1);
    expect_record(1, 3, 0, 2, 1'b1);
    expect_count("grp_err after the clear", int'(flush_regs_grp_state[1][3].err), 0);
  endtask

  // a second clear with a later sequence is ignored while the first is pending
  task automatic case_second_clear();
    start_case("second clear while one is pending");
    push_write(0, 1);
    push_flush(0, 1, 16'h1);
    push_clear(0, 1);
    push_write(0, 1);
    push_flush(0, 1, 16'h2);
    push_flush(0, 1, 16'h3);
    cycles(12);
    retire(0, 1, 1'b1, PICK_NEWEST);
    cycles(2);
    push_clear(0, 1);
    cycles(4);
    retire(0, 1, 1'b0);
    drain();
    expect_done(0, 1, 0, 1, 1'b1);
    expect_done(0, 1, 1, 2, 1'b1);
    expect_done(0, 1, 2, 3, 1'b1);
  endtask

  task automatic case_latency();
    start_case("latency");
    measure_latency      = 1'b1;
    record_latency_max   = 0;
    response_latency_max = 0;
    for (int i = 0; i < 8; i++) begin
      push_write(i % NUM_HOSTS, i % NUM_GROUPS);
      push_flush(i % NUM_HOSTS, i % NUM_GROUPS, 16'(i));
      push_write(i % NUM_HOSTS, (i + 1) % NUM_GROUPS);
      push_sync(i % NUM_HOSTS, (i + 1) % NUM_GROUPS);
      cycles(8);
      retire(i % NUM_HOSTS, i % NUM_GROUPS, 1'b0);
      cycles(8);
      retire(i % NUM_HOSTS, (i + 1) % NUM_GROUPS, 1'b0);
      cycles(8);
    end
    drain();
    measure_latency = 1'b0;
    $display("busy fall to record valid %0d cycles, to flush_sync data %0d cycles",
             record_latency_max, response_latency_max);
    if (record_latency_max > RECORD_LATENCY) begin
      fail($sformatf("record latency %0d", record_latency_max));
    end
    if (response_latency_max > RESPONSE_LATENCY) begin
      fail($sformatf("flush_sync latency %0d", response_latency_max));
    end
  endtask

  task automatic case_wrap();
    start_case("sequence wrap");
    for (int i = 0; i < 65540; i++) begin
      if (i % 5 == 0) begin
        push_write(1, 1);
      end
      push_flush(1, 1, 16'(i));
      while (stream_q.size() > 8) begin
        if ((trk_writes[1][1].size() > 0) && chance(50)) begin
          retire(1, 1, 1'b0);
        end
        step();
      end
    end
    drain();
    expect_count("last sequence", int'(flush_regs_grp_state[1][1].seq_done), 65540 % 65536);
    expect_count("last record", int'(log_record[1][1][log_record[1][1].size()-1].seq),
                 65540 % 65536);
  endtask

  task automatic case_random(input int items);
    start_case("random traffic");
    random_traffic = 1'b1;
    random_items   = items;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ready_percent[h] = 30 + $urandom_range(70);
    end
    while (random_items > 0) begin
      step();
    end
    random_traffic = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      link_ctrl[h] = 1'b1;
    end
    drain();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);
    if (!$value$plusargs("trace_host=%d", trace_host)) begin
      trace_host = -1;
    end
    if (!$value$plusargs("trace_group=%d", trace_group)) begin
      trace_group = 0;
    end
    cycle  = 0;
    errors = 0;

    case_empty_behind_busy();
    case_full_ring();
    case_error_after_next_drained();
    case_deferred_clear();
    case_clear_idle();
    case_set_and_clear_together();
    case_coalescing();
    case_coalescing_window();
    case_sync_interleaved();
    case_link_down();
    case_backpressure();
    case_status_change_while_held();
    case_no_coalescing_while_held();
    case_drop_after_clear();
    case_drop_then_clear();
    case_second_clear();
    case_latency();
    case_wrap();
    case_random(60_000);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

endmodule
