module tb_gdv_flush;
  import gdv_pkg::*;
  import gdv_case_pkg::*;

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
    int         id;
    bit         marked;
  } item_t;

  typedef struct {
    int group;
    bit err;
  } mark_t;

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

  typedef enum int {
    CMD_WRITE,
    CMD_FLUSH,
    CMD_SYNC,
    CMD_STALE_FLUSH,
    CMD_GRP_WRITE,
    CMD_CLEAR,
    CMD_PROGRAM,
    CMD_RETIRE,
    CMD_RETIRE_RANDOM,
    CMD_LINK_DOWN,
    CMD_LINK_UP,
    CMD_READY,
    CMD_WAIT,
    CMD_DRAIN,
    CMD_WRAP,
    CMD_RANDOM,
    CMD_MEASURE,
    CMD_EXPECT_DONE,
    CMD_EXPECT_RECORD,
    CMD_EXPECT_COMPLETIONS,
    CMD_EXPECT_RECORDS,
    CMD_EXPECT_RESPONSES,
    CMD_EXPECT_PENDING,
    CMD_EXPECT_GRP_ERR,
    CMD_EXPECT_RECORD_ADDR,
    CMD_EXPECT_COALESCE,
    CMD_EXPECT_SEQ_DONE,
    CMD_EXPECT_LAST_RECORD,
    CMD_EXPECT_RECORD_WITHIN,
    CMD_EXPECT_RECORD_AFTER,
    CMD_EXPECT_DONE_WITHIN,
    CMD_EXPECT_DONE_LATER,
    CMD_EXPECT_LATENCY
  } command_e;

  typedef struct {
    command_e kind;
    int       arg[6];
    string    where;
  } command_t;

  // dut ports
  logic                                                        clk;
  logic                                                        rst_n;
  logic        [NUM_HOSTS-1:0]                                 host_link_up;
  logic                                                        tracker_flush_op_valid;
  flush_op_t                                                   tracker_flush_op;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 tracker_flush_grp_err_set;
  logic        [NUM_HOSTS-1:0]                                 ingress_flush_clear_mark;
  logic        [NUM_HOSTS-1:0][   GROUP_W-1:0]                 ingress_flush_clear_group;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_tracker_epoch_free;
  logic        [NUM_HOSTS-1:0]                                 flush_route_rsp_valid;
  reg_rsp_t    [NUM_HOSTS-1:0]                                 flush_route_rsp;
  grp_state_t  [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_regs_grp_state;
  logic        [NUM_HOSTS-1:0]                                 flush_outbound_rec_valid;
  record_req_t [NUM_HOSTS-1:0]                                 flush_outbound_rec;
  logic        [NUM_HOSTS-1:0]                                 outbound_flush_rec_ready;
  logic                                                        flush_drain_idle;
  logic        [NUM_HOSTS-1:0]                                 flush_drain_busy;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_drain_last_err;

  gdv_flush u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_link_up             (host_link_up),
      .tracker_flush_op_valid   (tracker_flush_op_valid),
      .tracker_flush_op         (tracker_flush_op),
      .tracker_flush_epoch_busy (tracker_flush_epoch_busy),
      .tracker_flush_epoch_err  (tracker_flush_epoch_err),
      .tracker_flush_grp_err_set(tracker_flush_grp_err_set),
      .ingress_flush_clear_mark (ingress_flush_clear_mark),
      .ingress_flush_clear_group(ingress_flush_clear_group),
      .flush_tracker_epoch_free (flush_tracker_epoch_free),
      .flush_route_rsp_valid    (flush_route_rsp_valid),
      .flush_route_rsp          (flush_route_rsp),
      .flush_regs_grp_state     (flush_regs_grp_state),
      .flush_outbound_rec_valid (flush_outbound_rec_valid),
      .flush_outbound_rec       (flush_outbound_rec),
      .outbound_flush_rec_ready (outbound_flush_rec_ready),
      .flush_drain_idle         (flush_drain_idle),
      .flush_drain_busy         (flush_drain_busy),
      .flush_drain_last_err     (flush_drain_last_err)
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
  int item_count;

  // clear marks of the ingress stand-in, waiting and then in flight until recorded
  localparam int unsigned MARK_DEPTH = gdv_ingress_pkg::STREAM_DEPTH + 3;
  int mark_wait[NUM_HOSTS][$];
  mark_t mark_flight[NUM_HOSTS][$];
  bit clear_err_now;
  bit clear_err_d1;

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

  // script state
  string case_dir;
  int wait_left;
  bit draining;
  int drain_waited;
  int spread_host;
  int spread_left;
  int spread_percent;
  int spread_err;
  int wrap_host;
  int wrap_group;
  int wrap_count;
  int wrap_index;
  bit wrap_active;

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

  function automatic bit is_clear(input flush_op_t op);
    return (op.op == SEG_GRP_WRITE) && (op.reg_offset[GRP_REG_W-1:0] == HREG_GRP_ERR[GRP_REG_W-1:0])
        && op.reg_wdata[0];
  endfunction

  // stimulus helpers
  task automatic push_write(input int h, input int g);
    item_t item;
    item.kind   = ITEM_WRITE;
    item.host   = h;
    item.group  = g;
    item.op     = '0;
    item.id     = item_count++;
    item.marked = 1'b0;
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
    item.id            = item_count++;
    item.marked        = is_clear(item.op) && !stale && link_ctrl[h];
    if (item.marked) begin
      mark_wait[h].push_back(item.id);
    end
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

    // A clear is marked the cycle after its W beat is taken, which is when the script issues it,
    // and stays in flight until the op register here takes it. A link-down drops every mark.
    clear_err_now = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (!link_ctrl[h]) begin
        mark_wait[h].delete();
        mark_flight[h].delete();
      end
    end
    if (op_valid_d1 && is_clear(op_d1) && !op_d1.stale && link_ctrl[int'(op_d1.host)]) begin
      int h;
      h = int'(op_d1.host);
      if (mark_flight[h].size() == 0) begin
        fail($sformatf("clear of host %0d group %0d recorded without its mark", h, op_d1.group));
      end else begin
        mark_t front;
        front = mark_flight[h].pop_front();
        if (front.group != int'(op_d1.group)) begin
          fail($sformatf("clear of host %0d group %0d recorded against the mark of group %0d", h,
                         op_d1.group, front.group));
        end
        clear_err_now = front.err;
      end
    end
    ingress_flush_clear_mark  = '0;
    ingress_flush_clear_group = GROUP_W'($urandom);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      // a mark follows a W beat taken with the link served, so never in the cycle of a rise
      if ((mark_wait[h].size() > 0) && (mark_flight[h].size() < MARK_DEPTH) && link_d1[h]) begin
        mark_t mark;
        int    id;
        id = mark_wait[h].pop_front();
        mark.err = 1'b0;
        mark.group = -1;
        foreach (stream_q[i]) begin
          if (stream_q[i].id == id) begin
            mark.group = stream_q[i].group;
          end
        end
        if (mark.group < 0) begin
          fail($sformatf("mark of host %0d for a clear that left the stream", h));
        end else begin
          ingress_flush_clear_mark[h]  = 1'b1;
          ingress_flush_clear_group[h] = GROUP_W'(mark.group);
          mark_flight[h].push_back(mark);
        end
      end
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
      // a clear never reaches the flush unit ahead of its mark
      if ((trk_pending[h][g] < NUM_EPOCHS) && !(item.marked && (item.id inside {mark_wait[h]}))) begin
        void'(stream_q.pop_front());
        if (item.kind == ITEM_WRITE) begin
          trk_count[h][g][trk_current[h][g]]++;
          trk_writes[h][g].push_back(trk_current[h][g]);
        end else begin
          tracker_flush_op_valid = 1'b1;
          tracker_flush_op       = item.op;
          // stage 2 of the ordering point marks an op stale while the link is down
          if (!link_ctrl[h] && is_clear(item.op)) begin
            tracker_flush_op.stale = 1'b1;
          end
          if (item.op.op inside {SEG_FLUSH, SEG_SYNC}) begin
            tracker_flush_op.epoch = EPOCH_W'(trk_current[h][g]);
            trk_current[h][g]      = (trk_current[h][g] + 1) % NUM_EPOCHS;
            trk_pending[h][g]++;
          end
        end
      end
    end
    tracker_flush_grp_err_set = set;

    // an error reaches every clear marked so far, this cycle's mark included
    for (int h = 0; h < NUM_HOSTS; h++) begin
      foreach (mark_flight[h][i]) begin
        if (set[h][mark_flight[h][i].group]) begin
          mark_flight[h][i].err = 1'b1;
        end
      end
    end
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

  task automatic model_op(input flush_op_t op, input bit clear_err);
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
        m_grp_err[h][g]       = clear_err;
        m_clear_pending[h][g] = 1'b0;
      end else if (!m_clear_pending[h][g]) begin
        m_clear_pending[h][g]   = 1'b1;
        m_clear_seq[h][g]       = m_seq_next[h][g] + 1'b1;
        m_err_after_clear[h][g] = clear_err;
      end else if (m_clear_seq[h][g] == m_seq_next[h][g] + 1'b1) begin
        m_err_after_clear[h][g] = clear_err;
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
    for (int i = 0; i < m_unreported[h][g].size(); i++) begin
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
      model_op(op_d2, clear_err_d1);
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
          for (int i = 0; i < m_ring[h][g].size(); i++) begin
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

    op_valid_d2  = op_valid_d1;
    op_d2        = op_d1;
    clear_err_d1 = clear_err_now;
    op_valid_d1 = tracker_flush_op_valid;
    op_d1       = tracker_flush_op;
    busy_d1     = tracker_flush_epoch_busy;
    err_d1      = tracker_flush_epoch_err;
    set_d1      = tracker_flush_grp_err_set;
    link_d1     = host_link_up;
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

  task automatic reset_all();
    rst_n = 1'b0;
    stream_q.delete();
    retire_q.delete();
    item_count = 0;
    clear_err_now = 1'b0;
    clear_err_d1 = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      mark_wait[h].delete();
      mark_flight[h].delete();
    end
    random_traffic  = 1'b0;
    measure_latency = 1'b0;
    wait_left       = 0;
    draining        = 1'b0;
    spread_left     = 0;
    wrap_active     = 1'b0;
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
    ingress_flush_clear_mark  = '0;
    ingress_flush_clear_group = '0;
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
  endtask

  task automatic program_group(input int h, input int g, input logic [COALESCE_W-1:0] coalesce);
    push_grp_write(h, g, HREG_GRP_RECORD_LO, 32'h8000_0000 + 32'(h * 256 + g * 16));
    push_grp_write(h, g, HREG_GRP_RECORD_HI, 32'h0000_00a0 + 32'(h));
    push_grp_write(h, g, HREG_GRP_COALESCE, 32'(coalesce));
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

  // case scripts
  task automatic expect_time(input string what, input longint got, input longint limit,
                             input bit at_most, input bit exact);
    string relation;
    if (exact) begin
      relation = "exactly";
    end else if (at_most) begin
      relation = "at most";
    end else begin
      relation = "more than";
    end
    if (exact ? (got != limit) : (at_most ? (got > limit) : (got <= limit))) begin
      fail($sformatf("%s: %0d cycles, expected %s %0d", what, got, relation, limit));
    end
  endtask

  function automatic string command_syntax(input command_e kind);
    case (kind)
      CMD_WRITE:                return "write h g";
      CMD_FLUSH:                return "flush h g t";
      CMD_SYNC:                 return "sync h g";
      CMD_STALE_FLUSH:          return "stale_flush h g t";
      CMD_GRP_WRITE:            return "grp_write h g r n";
      CMD_CLEAR:                return "clear h g";
      CMD_PROGRAM:              return "program h g n";
      CMD_RETIRE:               return "retire h g s p";
      CMD_RETIRE_RANDOM:        return "retire_random h n n n";
      CMD_LINK_DOWN:            return "link_down h";
      CMD_LINK_UP:              return "link_up h";
      CMD_READY:                return "ready a n";
      CMD_WAIT:                 return "wait n";
      CMD_DRAIN:                return "drain";
      CMD_WRAP:                 return "wrap h g n";
      CMD_RANDOM:               return "random n";
      CMD_MEASURE:              return "measure_latency";
      CMD_EXPECT_DONE:          return "expect done h g n n s";
      CMD_EXPECT_RECORD:        return "expect record h g n n s";
      CMD_EXPECT_COMPLETIONS:   return "expect completions h g n";
      CMD_EXPECT_RECORDS:       return "expect records h g n";
      CMD_EXPECT_RESPONSES:     return "expect responses h g n";
      CMD_EXPECT_PENDING:       return "expect pending h g n";
      CMD_EXPECT_GRP_ERR:       return "expect grp_err h g n";
      CMD_EXPECT_RECORD_ADDR:   return "expect record_addr h g n";
      CMD_EXPECT_COALESCE:      return "expect coalesce h g n";
      CMD_EXPECT_SEQ_DONE:      return "expect seq_done h g n";
      CMD_EXPECT_LAST_RECORD:   return "expect last_record h g n";
      CMD_EXPECT_RECORD_WITHIN: return "expect record_within h g n n n";
      CMD_EXPECT_RECORD_AFTER:  return "expect record_after h g n n n";
      CMD_EXPECT_DONE_WITHIN:   return "expect done_within h g n n n";
      CMD_EXPECT_DONE_LATER:    return "expect done_later h g n n n";
      default:                  return "expect latency n n";
    endcase
  endfunction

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
      "t": return parse_number(text, value) && (value <= 16'hffff);
      "n": return parse_number(text, value);
      "s": begin
        value = int'(text == "err");
        return (text == "ok") || (text == "err");
      end
      "p": begin
        value = (text == "newest") ? PICK_NEWEST : PICK_OLDEST;
        return (text == "oldest") || (text == "newest");
      end
      "r": begin
        case (text)
          "record_lo": value = int'(HREG_GRP_RECORD_LO);
          "record_hi": value = int'(HREG_GRP_RECORD_HI);
          "coalesce":  value = int'(HREG_GRP_COALESCE);
          "err":       value = int'(HREG_GRP_ERR);
          default:     return 1'b0;
        endcase
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  // a retire without a pick takes the oldest write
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
      match         = (words.size() <= form.size())
          && ((words.size() == form.size()) || (form[form.size()-1] == "p"
                                                 && words.size() == form.size() - 1));
      slot = 0;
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

  task automatic add_line(ref command_t script[$], input string text);
    if (!parse_line(text, {case_name, " setup"}, script)) begin
      fail($sformatf("cannot parse the setup line '%s'", text));
    end
  endtask

  // every group is programmed after reset, as a driver would
  task automatic add_setup(ref command_t script[$]);
    add_line(script, "wait 1");
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        add_line(script, $sformatf("program %0d %0d 0", h, g));
      end
    end
    add_line(script, $sformatf("wait %0d", 2 * NUM_HOSTS * NUM_GROUPS * 3 + 4));
  endtask

  task automatic load_case(input string name, ref command_t script[$], output bit ok);
    string path;
    string lines[$];
    string places[$];
    bit    stated;
    path = {case_dir, "/", name, ".case"};
    ok   = read_case(path, lines, places);
    if (!ok) begin
      fail($sformatf("case file %s not found", path));
      return;
    end
    stated = 1'b0;
    foreach (lines[i]) begin
      int count;
      count = script.size();
      if (!parse_line(lines[i], places[i], script)) begin
        fail($sformatf("%s: cannot parse '%s'", places[i], lines[i]));
        ok = 1'b0;
      end else if ((script.size() > count) && (script[$].kind >= CMD_EXPECT_DONE)) begin
        stated = 1'b1;
      end
    end
    if (!stated) begin
      fail($sformatf("%s states no expected outcome", path));
      ok = 1'b0;
    end
  endtask

  task automatic build_case(input string name, ref command_t script[$], output bit ok);
    script.delete();
    ok = 1'b1;
    add_setup(script);
    case (name)
      "backpressure": begin
        add_line(script, "ready all 0");
        for (int i = 0; i < 6; i++) begin
          for (int g = 0; g < NUM_GROUPS; g++) begin
            add_line(script, $sformatf("write 0 %0d", g));
            add_line(script, $sformatf("flush 0 %0d %0d", g, 16 * g + i));
          end
        end
        add_line(script, "retire_random 0 60 40 30");
        add_line(script, "ready all 20");
        add_line(script, "drain");
        for (int g = 0; g < NUM_GROUPS; g++) begin
          add_line(script, $sformatf("expect completions 0 %0d 6", g));
        end
      end
      "latency": begin
        add_line(script, "measure_latency");
        for (int i = 0; i < 8; i++) begin
          add_line(script, $sformatf("write %0d %0d", i % NUM_HOSTS, i % NUM_GROUPS));
          add_line(script, $sformatf("flush %0d %0d %0d", i % NUM_HOSTS, i % NUM_GROUPS, i));
          add_line(script, $sformatf("write %0d %0d", i % NUM_HOSTS, (i + 1) % NUM_GROUPS));
          add_line(script, $sformatf("sync %0d %0d", i % NUM_HOSTS, (i + 1) % NUM_GROUPS));
          add_line(script, "wait 8");
          add_line(script, $sformatf("retire %0d %0d ok", i % NUM_HOSTS, i % NUM_GROUPS));
          add_line(script, "wait 8");
          add_line(script, $sformatf("retire %0d %0d ok", i % NUM_HOSTS, (i + 1) % NUM_GROUPS));
          add_line(script, "wait 8");
        end
        add_line(script, "drain");
        add_line(script, $sformatf("expect latency %0d %0d", RECORD_LATENCY, RESPONSE_LATENCY));
      end
      "sequence_wrap": begin
        add_line(script, "wrap 1 1 65540");
        add_line(script, "drain");
        add_line(script, $sformatf("expect seq_done 1 1 %0d", 65540 % 65536));
        add_line(script, $sformatf("expect last_record 1 1 %0d", 65540 % 65536));
      end
      "random_traffic": begin
        add_line(script, "random 60000");
        add_line(script, "drain");
      end
      default: begin
        load_case(name, script, ok);
      end
    endcase
  endtask

  // one record of a script, at the current cycle
  task automatic execute(input command_t command);
    int h;
    int g;
    int arg[6];
    arg = command.arg;
    h   = arg[0];
    g   = arg[1];
    case (command.kind)
      CMD_WRITE:       push_write(h, g);
      CMD_FLUSH:       push_flush(h, g, 16'(arg[2]));
      CMD_SYNC:        push_sync(h, g);
      CMD_STALE_FLUSH: push_op(h, g, SEG_FLUSH, 16'(arg[2]), HREG_FLUSH_REQ, '0, 1'b1);
      CMD_GRP_WRITE:   push_grp_write(h, g, REG_OFFSET_W'(arg[2]), 32'(arg[3]));
      CMD_CLEAR:       push_clear(h, g);
      CMD_PROGRAM:     program_group(h, g, COALESCE_W'(arg[2]));
      CMD_RETIRE:      retire(h, g, arg[2] != 0, pick_e'(arg[3]));
      CMD_LINK_DOWN:   link_down(h);
      CMD_LINK_UP:     link_ctrl[h] = 1'b1;
      CMD_READY: begin
        for (int i = 0; i < NUM_HOSTS; i++) begin
          if ((h < 0) || (h == i)) begin
            ready_percent[i] = arg[1];
          end
        end
      end
      CMD_WAIT: wait_left = arg[0];
      CMD_DRAIN: begin
        draining     = 1'b1;
        drain_waited = 0;
      end
      CMD_RETIRE_RANDOM: begin
        spread_host    = h;
        spread_left    = arg[1];
        spread_percent = arg[2];
        spread_err     = arg[3];
      end
      CMD_WRAP: begin
        wrap_host   = h;
        wrap_group  = g;
        wrap_count  = arg[2];
        wrap_index  = 0;
        wrap_active = 1'b1;
      end
      CMD_RANDOM: begin
        random_traffic = 1'b1;
        random_items   = arg[0];
        for (int i = 0; i < NUM_HOSTS; i++) begin
          ready_percent[i] = 30 + $urandom_range(70);
        end
      end
      CMD_MEASURE: begin
        measure_latency      = 1'b1;
        record_latency_max   = 0;
        response_latency_max = 0;
      end
      CMD_EXPECT_DONE:        expect_done(h, g, arg[2], arg[3], arg[4] != 0);
      CMD_EXPECT_RECORD:      expect_record(h, g, arg[2], arg[3], arg[4] != 0);
      CMD_EXPECT_COMPLETIONS: expect_count(command.where, log_done[h][g].size(), arg[2]);
      CMD_EXPECT_RECORDS:     expect_count(command.where, log_record[h][g].size(), arg[2]);
      CMD_EXPECT_RESPONSES:   expect_count(command.where, log_response[h][g].size(), arg[2]);
      CMD_EXPECT_PENDING:     expect_count(command.where, trk_pending[h][g], arg[2]);
      CMD_EXPECT_GRP_ERR:
      expect_count(command.where, int'(flush_regs_grp_state[h][g].err), arg[2]);
      CMD_EXPECT_RECORD_ADDR: begin
        if (flush_regs_grp_state[h][g].record_addr != HOST_ADDR_W'(arg[2])) begin
          fail($sformatf("%s: record address %h, expected %h", command.where,
                         flush_regs_grp_state[h][g].record_addr, arg[2]));
        end
      end
      CMD_EXPECT_COALESCE:
      expect_count(command.where, int'(flush_regs_grp_state[h][g].coalesce), arg[2]);
      CMD_EXPECT_SEQ_DONE:
      expect_count(command.where, int'(flush_regs_grp_state[h][g].seq_done), arg[2]);
      CMD_EXPECT_LAST_RECORD: begin
        if (log_record[h][g].size() == 0) begin
          fail($sformatf("%s: no record", command.where));
        end else begin
          expect_count(command.where, int'(log_record[h][g][$].seq), arg[2]);
        end
      end
      CMD_EXPECT_RECORD_WITHIN, CMD_EXPECT_RECORD_AFTER: begin
        if ((arg[2] >= log_record[h][g].size()) || (arg[3] >= log_done[h][g].size())) begin
          fail($sformatf("%s: no record %0d or completion %0d", command.where, arg[2], arg[3]));
        end else begin
          expect_time(command.where, log_record[h][g][arg[2]].cycle - log_done[h][g][arg[3]].cycle,
                      longint'(arg[4]), 1'b1, command.kind == CMD_EXPECT_RECORD_AFTER);
        end
      end
      CMD_EXPECT_DONE_WITHIN, CMD_EXPECT_DONE_LATER: begin
        if ((arg[2] >= log_done[h][g].size()) || (arg[3] >= log_done[h][g].size())) begin
          fail($sformatf("%s: no completion %0d or %0d", command.where, arg[2], arg[3]));
        end else begin
          expect_time(command.where, log_done[h][g][arg[2]].cycle - log_done[h][g][arg[3]].cycle,
                      longint'(arg[4]), command.kind == CMD_EXPECT_DONE_WITHIN, 1'b0);
        end
      end
      default: begin
        measure_latency = 1'b0;
        $display("busy fall to record valid %0d cycles, to flush_sync data %0d cycles",
                 record_latency_max, response_latency_max);
        if (record_latency_max > arg[0]) begin
          fail($sformatf("record latency %0d", record_latency_max));
        end
        if (response_latency_max > arg[1]) begin
          fail($sformatf("flush_sync latency %0d", response_latency_max));
        end
      end
    endcase
  endtask

  function automatic bit script_busy();
    return (wait_left > 0) || draining || wrap_active || (spread_left > 0)
        || (random_traffic && (random_items > 0));
  endfunction

  // stimulus of the running generators for the next cycle
  task automatic prepare();
    if (wrap_active) begin
      while ((wrap_index < wrap_count) && (stream_q.size() <= 8)) begin
        if (wrap_index % 5 == 0) begin
          push_write(wrap_host, wrap_group);
        end
        push_flush(wrap_host, wrap_group, 16'(wrap_index));
        wrap_index++;
      end
      if (stream_q.size() <= 8) begin
        wrap_active = 1'b0;
      end else if ((trk_writes[wrap_host][wrap_group].size() > 0) && chance(50)) begin
        retire(wrap_host, wrap_group, 1'b0);
      end
    end

    if (spread_left > 0) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (chance(spread_percent)) begin
          retire(spread_host, g, chance(spread_err));
        end
      end
    end

    if (random_traffic && (random_items == 0)) begin
      random_traffic = 1'b0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        link_ctrl[h] = 1'b1;
      end
    end
  endtask

  // a drain retires writes at random until every answer is out, then waits four cycles
  task automatic run_case(input string name, input command_t script[$]);
    int pc;
    case_name = name;
    reset_all();
    pc = 0;
    forever begin
      while (!script_busy() && (pc < script.size())) begin
        execute(script[pc]);
        prepare();
        pc++;
      end
      if (!script_busy()) begin
        break;
      end

      if (draining && quiet()) begin
        draining  = 1'b0;
        wait_left = 4;
      end else if (draining) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          for (int g = 0; g < NUM_GROUPS; g++) begin
            if ((trk_writes[h][g].size() > 0) && chance(30)) begin
              retire(h, g, 1'b0);
            end
          end
        end
      end

      step();

      if (wait_left > 0) begin
        wait_left--;
      end
      if (spread_left > 0) begin
        spread_left--;
      end
      if (draining) begin
        drain_waited++;
        if (drain_waited > DRAIN_LIMIT) begin
          fail("drain did not finish");
          draining = 1'b0;
        end
      end
      prepare();
    end
    $display("%s done at cycle %0d", name, cycle);
  endtask

  initial begin
    int unsigned seed;
    string       cases[$];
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
    if (!$value$plusargs("cases=%s", case_dir)) begin
      case_dir = "dv/tests/cases";
    end
    cycle  = 0;
    errors = 0;

    // files in the case folder, then cases built here
    cases = '{
        "flush_empty_behind_busy",
        "flush_full_ring",
        "flush_error_after_next_drained",
        "flush_deferred_clear",
        "flush_clear_idle",
        "flush_error_set_with_clear",
        "flush_status_change_closes_batch",
        "flush_coalescing_window",
        "flush_sync_interleaved",
        "flush_link_down",
        "flush_status_change_while_record_held",
        "flush_no_coalescing_while_held",
        "flush_drop_after_recorded_clear",
        "flush_drop_then_clear",
        "flush_second_clear_ignored",
        "flush_clear_waits_loss_after_mark",
        "flush_clear_waits_loss_with_mark",
        "flush_clear_waits_loss_before_mark",
        "backpressure",
        "latency",
        "sequence_wrap",
        "random_traffic"
    };
    foreach (cases[i]) begin
      command_t script[$];
      bit       ok;
      case_name = cases[i];
      build_case(cases[i], script, ok);
      if (ok) begin
        run_case(cases[i], script);
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

endmodule
