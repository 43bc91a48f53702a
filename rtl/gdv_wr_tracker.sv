module gdv_wr_tracker
  import gdv_pkg::*;
  import gdv_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_HOSTS-1:0] host_link_up,
    input logic [NUM_HOSTS-1:0] ingress_tracker_seg_valid,
    input seg_t [NUM_HOSTS-1:0] ingress_tracker_seg,
    output logic [NUM_HOSTS-1:0] tracker_ingress_seg_ready,
    output logic tracker_sched_aw_valid,
    output aw_seg_t tracker_sched_aw,
    input logic [NUM_HOSTS-1:0] sched_tracker_aw_afull,
    output logic tracker_sched_ar_valid,
    output ar_seg_t tracker_sched_ar,
    input logic [NUM_HOSTS-1:0] sched_tracker_ar_afull,
    input logic sched_tracker_drop_valid,
    input logic [WR_TRK_W-1:0] sched_tracker_drop_tracker,
    output logic [NUM_HOSTS-1:0] tracker_sched_drop_retire,
    input logic route_tracker_b_valid,
    input mem_b_t route_tracker_b,
    output logic tracker_route_rd_alloc_valid,
    output rd_trk_alloc_t tracker_route_rd_alloc,
    input logic [NUM_HOSTS-1:0] route_tracker_rd_free_valid,
    input logic [NUM_HOSTS-1:0][RD_TRK_W-1:0] route_tracker_rd_free_tracker,
    output logic [NUM_HOSTS-1:0] tracker_ingress_win_dec_valid,
    output logic [NUM_HOSTS-1:0][WIN_W-1:0] tracker_ingress_win_dec_window,
    output logic tracker_flush_op_valid,
    output flush_op_t tracker_flush_op,
    output logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy,
    output logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err,
    output logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0] tracker_flush_grp_err_set,
    input logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0] flush_tracker_epoch_free,
    output logic tracker_regs_op_valid,
    output reg_op_t tracker_regs_op,
    input logic [NUM_HOSTS-1:0] regs_tracker_op_afull,
    output logic [NUM_HOSTS-1:0][WR_SEQ_W-1:0] tracker_regs_retire_seq,
    output logic [NUM_HOSTS-1:0] tracker_regs_mem_err,
    output logic [NUM_HOSTS-1:0] tracker_regs_err_count,
    output logic tracker_drain_idle,
    output logic [NUM_HOSTS-1:0] tracker_drain_busy,
    output logic [NUM_HOSTS-1:0][HOST_TRK_COUNT_W-1:0] tracker_drain_trackers
);

  localparam int unsigned STATE_W = $bits(wr_state_t);
  localparam int unsigned ORDER_COUNT_W = $clog2(NUM_WR_TRACKERS + 1);

  logic                                                       run_q;

  // stage 1
  logic       [  NUM_HOSTS-1:0][LINE_HASH_W-1:0]              line_index_s1;
  logic       [  NUM_HOSTS-1:0][ LINE_BANKS-1:0]              line_banks_s1;
  logic       [  NUM_HOSTS-1:0]                               line_hit_s1;
  logic       [  NUM_HOSTS-1:0]                               eligible_s1;
  logic       [  NUM_HOSTS-1:0]                               grant_s1;
  logic       [  NUM_HOSTS-1:0]                               write_s1;
  logic       [  NUM_HOSTS-1:0]                               read_s1;
  logic       [  NUM_HOSTS-1:0]                               close_s1;
  logic       [     HOST_W-1:0]                               host_s1;
  seg_t                                                       seg_s1;
  logic                                                       hit_s1;
  logic       [LINE_HASH_W-1:0]                               index_s1;
  logic       [ LINE_BANKS-1:0]                               banks_s1;
  logic       [  NUM_HOSTS-1:0]                               link_up_q;

  // stage 2
  logic                                                       valid_s2_q;
  logic       [     HOST_W-1:0]                               host_s2_q;
  seg_t                                                       seg_s2_q;
  logic                                                       hit_s2_q;
  logic       [LINE_HASH_W-1:0]                               line_index_s2_q;
  logic       [ LINE_BANKS-1:0]                               line_banks_s2_q;
  logic                                                       write_s2;
  logic                                                       read_s2;
  logic                                                       close_s2;
  logic                                                       reg_s2;
  logic                                                       stale_s2;
  logic       [ MEM_ADDR_W-1:0]                               row_addr_s2;
  logic       [  SEG_ROW_W-1:0]                               rows_s2;
  logic       [    EPOCH_W-1:0]                               epoch_s2;
  wr_state_t                                                  state_s2;

  // tables
  logic       [  NUM_HOSTS-1:0][   WR_SEQ_W-1:0]              alloc_seq_q;
  logic       [  NUM_HOSTS-1:0][   WR_SEQ_W-1:0]              retire_seq_q;
  logic       [  NUM_HOSTS-1:0][ NUM_GROUPS-1:0][EPOCH_W-1:0] epoch_current;
  logic       [  NUM_HOSTS-1:0][ NUM_GROUPS-1:0]              epoch_full;

  // trackers
  logic       [   WR_TRK_W-1:0]                               wr_alloc_index;
  logic       [  NUM_HOSTS-1:0]                               wr_can_alloc;
  logic       [   RD_TRK_W-1:0]                               rd_alloc_index;
  logic       [  NUM_HOSTS-1:0]                               rd_can_alloc;

  // retire
  logic       [  NUM_HOSTS-1:0]                               retire_valid;
  logic       [  NUM_HOSTS-1:0]                               retire_drop;
  logic       [  NUM_HOSTS-1:0][   WR_TRK_W-1:0]              retire_index;
  logic       [  NUM_HOSTS-1:0][    STATE_W-1:0]              retire_bits;
  wr_state_t  [  NUM_HOSTS-1:0]                               retire_state;
  logic       [  NUM_HOSTS-1:0]                               retire_b_err;
  logic       [  NUM_HOSTS-1:0]                               retire_fail;

  // held reads
  logic       [  NUM_HOSTS-1:0]                               held_push;
  held_read_t                                                 held_push_data;
  logic       [  NUM_HOSTS-1:0]                               held_pop;
  held_read_t [  NUM_HOSTS-1:0]                               held_head;
  logic       [  NUM_HOSTS-1:0]                               held_head_ready;
  logic       [  NUM_HOSTS-1:0]                               held_block;
  logic       [  NUM_HOSTS-1:0]                               release_ready;
  logic       [  NUM_HOSTS-1:0]                               release_grant;
  logic                                                       release_any;
  logic                                                       release_valid;
  ar_seg_t                                                    release_ar;

  // out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q     <= 1'b0;
      link_up_q <= '0;
    end else begin
      run_q     <= 1'b1;
      link_up_q <= host_link_up;
    end
  end

  // stage 1 eligibility per host head
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_s1
    assign line_index_s1[h] = line_hash(ingress_tracker_seg[h].addr);
    assign line_banks_s1[h] = line_banks(ingress_tracker_seg[h].addr, ingress_tracker_seg[h].beats);
    assign write_s1[h] = grant_s1[h] && (ingress_tracker_seg[h].op == SEG_WRITE);
    assign read_s1[h] = grant_s1[h] && (ingress_tracker_seg[h].op == SEG_READ);
    assign close_s1[h] = grant_s1[h] && ((ingress_tracker_seg[h].op == SEG_FLUSH)
                                       || (ingress_tracker_seg[h].op == SEG_SYNC));

    always_comb begin
      unique case (ingress_tracker_seg[h].op)
        SEG_WRITE: begin
          eligible_s1[h] = wr_can_alloc[h] && !sched_tracker_aw_afull[h]
                        && !(ingress_tracker_seg[h].persistent
                             && epoch_full[h][ingress_tracker_seg[h].group]);
        end
        SEG_READ: begin
          eligible_s1[h] = rd_can_alloc[h] && !sched_tracker_ar_afull[h] && !held_block[h] && !release_any;
        end
        SEG_FLUSH, SEG_SYNC: begin
          eligible_s1[h] = !epoch_full[h][ingress_tracker_seg[h].group];
        end
        SEG_GRP_WRITE: begin
          eligible_s1[h] = 1'b1;
        end
        SEG_REG_WRITE, SEG_REG_READ: begin
          eligible_s1[h] = !regs_tracker_op_afull[h];
        end
        default: begin
          eligible_s1[h] = 1'b0;
        end
      endcase
    end
  end

  gdv_rr_arb #(
      .N(NUM_HOSTS)
  ) u_stream_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ingress_tracker_seg_valid & eligible_s1 & {NUM_HOSTS{run_q}}),
      .advance(1'b1),
      .grant  (grant_s1)
  );

  // and-or select on the one-hot grant
  always_comb begin
    host_s1  = '0;
    seg_s1   = '0;
    hit_s1   = 1'b0;
    index_s1 = '0;
    banks_s1 = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (grant_s1[h]) begin
        host_s1 = host_s1 | HOST_W'(h);
      end
      seg_s1   = seg_s1 | (ingress_tracker_seg[h] & {$bits(seg_t) {grant_s1[h]}});
      hit_s1   = hit_s1 | (line_hit_s1[h] && grant_s1[h]);
      index_s1 = index_s1 | (line_index_s1[h] & {LINE_HASH_W{grant_s1[h]}});
      banks_s1 = banks_s1 | (line_banks_s1[h] & {LINE_BANKS{grant_s1[h]}});
    end
  end

  assign tracker_ingress_seg_ready = grant_s1;

  // stage 2 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= (grant_s1 != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_s1 != '0) begin
      host_s2_q       <= host_s1;
      seg_s2_q        <= seg_s1;
      hit_s2_q        <= hit_s1;
      line_index_s2_q <= index_s1;
      line_banks_s2_q <= banks_s1;
    end
  end

  // stage 2 decode
  assign write_s2 = valid_s2_q && (seg_s2_q.op == SEG_WRITE);
  assign read_s2 = valid_s2_q && (seg_s2_q.op == SEG_READ);
  assign close_s2 = valid_s2_q && ((seg_s2_q.op == SEG_FLUSH) || (seg_s2_q.op == SEG_SYNC));
  assign reg_s2 = valid_s2_q && ((seg_s2_q.op == SEG_REG_WRITE) || (seg_s2_q.op == SEG_REG_READ));
  // link_up_q holds the link state seen in stage 1
  assign stale_s2 = seg_s2_q.stale || !link_up_q[host_s2_q] || !host_link_up[host_s2_q];
  assign row_addr_s2 = {seg_s2_q.addr[MEM_ADDR_W-1:ROW_LSB], ROW_LSB'(0)};
  assign rows_s2 = seg_rows(seg_s2_q.addr, seg_s2_q.beats);
  assign epoch_s2 = epoch_current[host_s2_q][seg_s2_q.group];

  assign state_s2.group = seg_s2_q.group;
  assign state_s2.epoch = epoch_s2;
  assign state_s2.persistent = seg_s2_q.persistent;
  assign state_s2.window = seg_s2_q.window;
  assign state_s2.line_index = line_index_s2_q;
  assign state_s2.line_banks = line_banks_s2_q;

  // write segment to the aw queue
  assign tracker_sched_aw_valid = write_s2;
  assign tracker_sched_aw.host = host_s2_q;
  assign tracker_sched_aw.addr = row_addr_s2;
  assign tracker_sched_aw.rows = rows_s2;
  assign tracker_sched_aw.persistent = seg_s2_q.persistent;
  assign tracker_sched_aw.burst_last = seg_s2_q.last;
  assign tracker_sched_aw.tracker = wr_alloc_index;

  // read tracker allocation, held reads included
  assign tracker_route_rd_alloc_valid = read_s2;
  assign tracker_route_rd_alloc.host = host_s2_q;
  assign tracker_route_rd_alloc.slot = seg_s2_q.rd_slot;
  assign tracker_route_rd_alloc.tracker = rd_alloc_index;
  assign tracker_route_rd_alloc.first_beat = seg_s2_q.addr[BLOCK_LSB-1:BEAT_LSB];
  assign tracker_route_rd_alloc.beats = seg_s2_q.beats;
  assign tracker_route_rd_alloc.seg_last = seg_s2_q.last;
  assign tracker_route_rd_alloc.window = seg_s2_q.window;
  assign tracker_route_rd_alloc.stale = stale_s2;

  // flush path in stream order
  assign tracker_flush_op_valid = close_s2 || (valid_s2_q && (seg_s2_q.op == SEG_GRP_WRITE));
  assign tracker_flush_op.host = host_s2_q;
  assign tracker_flush_op.op = seg_s2_q.op;
  assign tracker_flush_op.group = seg_s2_q.group;
  assign tracker_flush_op.epoch = epoch_s2;
  assign tracker_flush_op.tag = seg_s2_q.reg_wdata[FLUSH_TAG_W-1:0];
  assign tracker_flush_op.rd_slot = seg_s2_q.rd_slot;
  assign tracker_flush_op.reg_offset = seg_s2_q.reg_offset;
  assign tracker_flush_op.reg_wdata = seg_s2_q.reg_wdata;
  assign tracker_flush_op.stale = stale_s2;

  // register operations behind the host's writes
  assign tracker_regs_op_valid = reg_s2;
  assign tracker_regs_op.host = host_s2_q;
  assign tracker_regs_op.write = (seg_s2_q.op == SEG_REG_WRITE);
  assign tracker_regs_op.offset = seg_s2_q.reg_offset;
  assign tracker_regs_op.wdata = seg_s2_q.reg_wdata;
  assign tracker_regs_op.rd_slot = seg_s2_q.rd_slot;
  assign tracker_regs_op.barrier = alloc_seq_q[host_s2_q];
  assign tracker_regs_op.stale = stale_s2;

  // ar port, a clean read in stage 2 first, then one held read
  assign release_ready = held_head_ready & ~sched_tracker_ar_afull;
  assign release_any = (release_ready != '0);
  assign release_valid = release_any && !(read_s2 && !hit_s2_q);

  gdv_rr_arb #(
      .N(NUM_HOSTS)
  ) u_release_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (release_ready),
      .advance(release_valid),
      .grant  (release_grant)
  );

  assign held_pop = release_valid ? release_grant : '0;

  always_comb begin
    release_ar = held_head[0].ar;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (release_grant[h]) begin
        release_ar = held_head[h].ar;
      end
    end
  end

  assign tracker_sched_ar_valid = (read_s2 && !hit_s2_q) || release_valid;

  always_comb begin
    if (read_s2 && !hit_s2_q) begin
      tracker_sched_ar.host    = host_s2_q;
      tracker_sched_ar.addr    = row_addr_s2;
      tracker_sched_ar.rows    = rows_s2;
      tracker_sched_ar.tracker = rd_alloc_index;
    end else begin
      tracker_sched_ar = release_ar;
    end
  end

  assign held_push_data.ar.host    = host_s2_q;
  assign held_push_data.ar.addr    = row_addr_s2;
  assign held_push_data.ar.rows    = rows_s2;
  assign held_push_data.ar.tracker = rd_alloc_index;
  assign held_push_data.barrier    = alloc_seq_q[host_s2_q];

  // per-host tables
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic mine_s2;

    assign mine_s2      = (host_s2_q == HOST_W'(h));
    assign held_push[h] = read_s2 && hit_s2_q && mine_s2;

    gdv_line_table u_line_table (
        .clk         (clk),
        .rst_n       (rst_n),
        .lookup_index(line_index_s1[h]),
        .lookup_banks(line_banks_s1[h]),
        .lookup_hit  (line_hit_s1[h]),
        .inc_valid   (write_s2 && mine_s2),
        .inc_index   (line_index_s2_q),
        .inc_banks   (line_banks_s2_q),
        .dec_valid   (retire_valid[h]),
        .dec_index   (retire_state[h].line_index),
        .dec_banks   (retire_state[h].line_banks)
    );

    gdv_epoch_table u_epoch_table (
        .clk        (clk),
        .rst_n      (rst_n),
        .claim_valid(close_s1[h]),
        .claim_group(ingress_tracker_seg[h].group),
        .inc_valid  (write_s2 && mine_s2 && seg_s2_q.persistent),
        .inc_group  (seg_s2_q.group),
        .close_valid(close_s2 && mine_s2),
        .close_group(seg_s2_q.group),
        .dec_valid  (retire_valid[h] && retire_state[h].persistent),
        .dec_group  (retire_state[h].group),
        .dec_epoch  (retire_state[h].epoch),
        .dec_err    (retire_fail[h]),
        .free       (flush_tracker_epoch_free[h]),
        .current    (epoch_current[h]),
        .full       (epoch_full[h]),
        .busy       (tracker_flush_epoch_busy[h]),
        .err        (tracker_flush_epoch_err[h])
    );

    gdv_held_reads u_held_reads (
        .clk       (clk),
        .rst_n     (rst_n),
        .claim     (read_s1[h] && line_hit_s1[h]),
        .push      (held_push[h]),
        .push_data (held_push_data),
        .pop       (held_pop[h]),
        .retire_seq(retire_seq_q[h]),
        .retire    (retire_valid[h]),
        .head      (held_head[h]),
        .head_ready(held_head_ready[h]),
        .block     (held_block[h])
    );

    // allocation and retire sequences
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alloc_seq_q[h]  <= '0;
        retire_seq_q[h] <= '0;
      end else begin
        if (write_s2 && mine_s2) begin
          alloc_seq_q[h] <= alloc_seq_q[h] + 1'b1;
        end
        if (retire_valid[h]) begin
          retire_seq_q[h] <= retire_seq_q[h] + 1'b1;
        end
      end
    end

    // retire effects
    assign retire_state[h] = wr_state_t'(retire_bits[h]);
    assign retire_b_err[h] = retire_valid[h] && !retire_drop[h] && route_tracker_b.resp[1];
    assign retire_fail[h]  = retire_drop[h] || retire_b_err[h];

    // unregistered, so the group error reaches gdv_flush at the same edge as the epoch error bit
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      assign tracker_flush_grp_err_set[h][g] = retire_fail[h] && retire_state[h].persistent
                                            && (retire_state[h].group == GROUP_W'(g));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracker_ingress_win_dec_valid[h] <= 1'b0;
        tracker_regs_mem_err[h]          <= 1'b0;
        tracker_regs_err_count[h]        <= 1'b0;
        tracker_sched_drop_retire[h]     <= 1'b0;
      end else begin
        tracker_ingress_win_dec_valid[h] <= retire_valid[h];
        tracker_regs_mem_err[h]          <= retire_b_err[h] && !retire_state[h].persistent;
        tracker_regs_err_count[h]        <= retire_b_err[h];
        tracker_sched_drop_retire[h]     <= retire_drop[h];
      end
    end

    always_ff @(posedge clk) begin
      if (retire_valid[h]) begin
        tracker_ingress_win_dec_window[h] <= retire_state[h].window;
      end
    end
  end

  assign tracker_regs_retire_seq = retire_seq_q;

  // tracker pools
  gdv_trk_pool #(
      .NUM    (NUM_WR_TRACKERS),
      .RESERVE(WR_RESERVE),
      .CAP    (WR_CAP)
  ) u_wr_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .claim_valid(write_s1),
      .alloc_valid(write_s2),
      .alloc_host (host_s2_q),
      .alloc_index(wr_alloc_index),
      .free_valid (retire_valid),
      .free_index (retire_index),
      .can_alloc  (wr_can_alloc)
  );

  gdv_trk_pool #(
      .NUM    (NUM_RD_TRACKERS),
      .RESERVE(RD_RESERVE),
      .CAP    (RD_CAP)
  ) u_rd_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .claim_valid(read_s1),
      .alloc_valid(read_s2),
      .alloc_host (host_s2_q),
      .alloc_index(rd_alloc_index),
      .free_valid (route_tracker_rd_free_valid),
      .free_index (route_tracker_rd_free_tracker),
      .can_alloc  (rd_can_alloc)
  );

  // write tracker order, state and retire
  logic [NUM_HOSTS-1:0][ORDER_COUNT_W-1:0] host_trackers;
  logic [NUM_HOSTS-1:0]                    host_empty;

  gdv_wr_order #(
      .STATE_W(STATE_W)
  ) u_wr_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (write_s2),
      .alloc_host  (host_s2_q),
      .alloc_index (wr_alloc_index),
      .alloc_state (state_s2),
      .drop_valid  (sched_tracker_drop_valid),
      .drop_index  (sched_tracker_drop_tracker),
      .b_valid     (route_tracker_b_valid),
      .b_host      (route_tracker_b.host),
      .retire_valid(retire_valid),
      .retire_drop (retire_drop),
      .retire_index(retire_index),
      .retire_state(retire_bits),
      .host_count  (host_trackers)
  );

  // drain status and idle flag
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_drain
    assign tracker_drain_trackers[h] = HOST_TRK_COUNT_W'(host_trackers[h]);
    assign host_empty[h] = (host_trackers[h] == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracker_drain_busy[h] <= 1'b0;
      end else begin
        tracker_drain_busy[h] <= valid_s2_q && (host_s2_q == HOST_W'(h));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_drain_idle <= 1'b1;
    end else begin
      tracker_drain_idle <= !valid_s2_q && (host_empty == '1);
    end
  end

endmodule
