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
    output logic [NUM_HOSTS-1:0] tracker_regs_err_count
);

  localparam int unsigned STATE_W = $bits(wr_state_t);

  logic                                                       run_q;

  // stage 1
  logic       [  NUM_HOSTS-1:0][LINE_HASH_W-1:0]              s1_line_index;
  logic       [  NUM_HOSTS-1:0][ LINE_BANKS-1:0]              s1_line_banks;
  logic       [  NUM_HOSTS-1:0]                               s1_line_hit;
  logic       [  NUM_HOSTS-1:0]                               s1_eligible;
  logic       [  NUM_HOSTS-1:0]                               s1_grant;
  logic       [  NUM_HOSTS-1:0]                               s1_write;
  logic       [  NUM_HOSTS-1:0]                               s1_read;
  logic       [  NUM_HOSTS-1:0]                               s1_close;
  logic       [     HOST_W-1:0]                               s1_host;
  seg_t                                                       s1_seg;
  logic                                                       s1_hit;
  logic       [LINE_HASH_W-1:0]                               s1_index;
  logic       [ LINE_BANKS-1:0]                               s1_banks;
  logic       [  NUM_HOSTS-1:0]                               link_up_q;

  // stage 2
  logic                                                       s2_valid_q;
  logic       [     HOST_W-1:0]                               s2_host_q;
  seg_t                                                       s2_seg_q;
  logic                                                       s2_hit_q;
  logic       [LINE_HASH_W-1:0]                               s2_line_index_q;
  logic       [ LINE_BANKS-1:0]                               s2_line_banks_q;
  logic                                                       s2_write;
  logic                                                       s2_read;
  logic                                                       s2_close;
  logic                                                       s2_reg;
  logic                                                       s2_stale;
  logic       [ MEM_ADDR_W-1:0]                               s2_row_addr;
  logic       [  SEG_ROW_W-1:0]                               s2_rows;
  logic       [    EPOCH_W-1:0]                               s2_epoch;
  wr_state_t                                                  s2_state;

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
    assign s1_line_index[h] = line_hash(ingress_tracker_seg[h].addr);
    assign s1_line_banks[h] = line_banks(ingress_tracker_seg[h].addr, ingress_tracker_seg[h].beats);
    assign s1_write[h] = s1_grant[h] && (ingress_tracker_seg[h].op == SEG_WRITE);
    assign s1_read[h] = s1_grant[h] && (ingress_tracker_seg[h].op == SEG_READ);
    assign s1_close[h] = s1_grant[h] && ((ingress_tracker_seg[h].op == SEG_FLUSH)
                                       || (ingress_tracker_seg[h].op == SEG_SYNC));

    always_comb begin
      unique case (ingress_tracker_seg[h].op)
        SEG_WRITE: begin
          s1_eligible[h] = wr_can_alloc[h] && !sched_tracker_aw_afull[h]
                        && !(ingress_tracker_seg[h].persistent
                             && epoch_full[h][ingress_tracker_seg[h].group]);
        end
        SEG_READ: begin
          s1_eligible[h] = rd_can_alloc[h] && !sched_tracker_ar_afull[h] && !held_block[h] && !release_any;
        end
        SEG_FLUSH, SEG_SYNC: begin
          s1_eligible[h] = !epoch_full[h][ingress_tracker_seg[h].group];
        end
        SEG_GRP_WRITE: begin
          s1_eligible[h] = 1'b1;
        end
        SEG_REG_WRITE, SEG_REG_READ: begin
          s1_eligible[h] = !regs_tracker_op_afull[h];
        end
        default: begin
          s1_eligible[h] = 1'b0;
        end
      endcase
    end
  end

  gdv_rr_arb #(
      .N(NUM_HOSTS)
  ) u_stream_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ingress_tracker_seg_valid & s1_eligible & {NUM_HOSTS{run_q}}),
      .advance(1'b1),
      .grant  (s1_grant)
  );

  // and-or select on the one-hot grant
  always_comb begin
    s1_host  = '0;
    s1_seg   = '0;
    s1_hit   = 1'b0;
    s1_index = '0;
    s1_banks = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (s1_grant[h]) begin
        s1_host = s1_host | HOST_W'(h);
      end
      s1_seg   = s1_seg | (ingress_tracker_seg[h] & {$bits(seg_t) {s1_grant[h]}});
      s1_hit   = s1_hit | (s1_line_hit[h] && s1_grant[h]);
      s1_index = s1_index | (s1_line_index[h] & {LINE_HASH_W{s1_grant[h]}});
      s1_banks = s1_banks | (s1_line_banks[h] & {LINE_BANKS{s1_grant[h]}});
    end
  end

  assign tracker_ingress_seg_ready = s1_grant;

  // stage 2 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= (s1_grant != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_grant != '0) begin
      s2_host_q       <= s1_host;
      s2_seg_q        <= s1_seg;
      s2_hit_q        <= s1_hit;
      s2_line_index_q <= s1_index;
      s2_line_banks_q <= s1_banks;
    end
  end

  // stage 2 decode
  assign s2_write = s2_valid_q && (s2_seg_q.op == SEG_WRITE);
  assign s2_read = s2_valid_q && (s2_seg_q.op == SEG_READ);
  assign s2_close = s2_valid_q && ((s2_seg_q.op == SEG_FLUSH) || (s2_seg_q.op == SEG_SYNC));
  assign s2_reg = s2_valid_q && ((s2_seg_q.op == SEG_REG_WRITE) || (s2_seg_q.op == SEG_REG_READ));
  // link_up_q holds the link state seen in stage 1
  assign s2_stale = s2_seg_q.stale || !link_up_q[s2_host_q] || !host_link_up[s2_host_q];
  assign s2_row_addr = {s2_seg_q.addr[MEM_ADDR_W-1:ROW_LSB], ROW_LSB'(0)};
  assign s2_rows = seg_rows(s2_seg_q.addr, s2_seg_q.beats);
  assign s2_epoch = epoch_current[s2_host_q][s2_seg_q.group];

  assign s2_state.group = s2_seg_q.group;
  assign s2_state.epoch = s2_epoch;
  assign s2_state.persistent = s2_seg_q.persistent;
  assign s2_state.window = s2_seg_q.window;
  assign s2_state.line_index = s2_line_index_q;
  assign s2_state.line_banks = s2_line_banks_q;

  // write segment to the aw queue
  assign tracker_sched_aw_valid = s2_write;
  assign tracker_sched_aw.host = s2_host_q;
  assign tracker_sched_aw.addr = s2_row_addr;
  assign tracker_sched_aw.rows = s2_rows;
  assign tracker_sched_aw.persistent = s2_seg_q.persistent;
  assign tracker_sched_aw.burst_last = s2_seg_q.last;
  assign tracker_sched_aw.tracker = wr_alloc_index;

  // read tracker allocation, held reads included
  assign tracker_route_rd_alloc_valid = s2_read;
  assign tracker_route_rd_alloc.host = s2_host_q;
  assign tracker_route_rd_alloc.slot = s2_seg_q.rd_slot;
  assign tracker_route_rd_alloc.tracker = rd_alloc_index;
  assign tracker_route_rd_alloc.first_beat = s2_seg_q.addr[BLOCK_LSB-1:BEAT_LSB];
  assign tracker_route_rd_alloc.beats = s2_seg_q.beats;
  assign tracker_route_rd_alloc.seg_last = s2_seg_q.last;
  assign tracker_route_rd_alloc.window = s2_seg_q.window;
  assign tracker_route_rd_alloc.stale = s2_stale;

  // flush path in stream order
  assign tracker_flush_op_valid = s2_close || (s2_valid_q && (s2_seg_q.op == SEG_GRP_WRITE));
  assign tracker_flush_op.host = s2_host_q;
  assign tracker_flush_op.op = s2_seg_q.op;
  assign tracker_flush_op.group = s2_seg_q.group;
  assign tracker_flush_op.epoch = s2_epoch;
  assign tracker_flush_op.tag = s2_seg_q.reg_wdata[FLUSH_TAG_W-1:0];
  assign tracker_flush_op.rd_slot = s2_seg_q.rd_slot;
  assign tracker_flush_op.reg_offset = s2_seg_q.reg_offset;
  assign tracker_flush_op.reg_wdata = s2_seg_q.reg_wdata;
  assign tracker_flush_op.stale = s2_stale;

  // register operations behind the host's writes
  assign tracker_regs_op_valid = s2_reg;
  assign tracker_regs_op.host = s2_host_q;
  assign tracker_regs_op.write = (s2_seg_q.op == SEG_REG_WRITE);
  assign tracker_regs_op.offset = s2_seg_q.reg_offset;
  assign tracker_regs_op.wdata = s2_seg_q.reg_wdata;
  assign tracker_regs_op.rd_slot = s2_seg_q.rd_slot;
  assign tracker_regs_op.barrier = alloc_seq_q[s2_host_q];
  assign tracker_regs_op.stale = s2_stale;

  // ar port, a clean read in stage 2 first, then one held read
  assign release_ready = held_head_ready & ~sched_tracker_ar_afull;
  assign release_any = (release_ready != '0);
  assign release_valid = release_any && !(s2_read && !s2_hit_q);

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

  assign tracker_sched_ar_valid = (s2_read && !s2_hit_q) || release_valid;

  always_comb begin
    if (s2_read && !s2_hit_q) begin
      tracker_sched_ar.host    = s2_host_q;
      tracker_sched_ar.addr    = s2_row_addr;
      tracker_sched_ar.rows    = s2_rows;
      tracker_sched_ar.tracker = rd_alloc_index;
    end else begin
      tracker_sched_ar = release_ar;
    end
  end

  assign held_push_data.ar.host    = s2_host_q;
  assign held_push_data.ar.addr    = s2_row_addr;
  assign held_push_data.ar.rows    = s2_rows;
  assign held_push_data.ar.tracker = rd_alloc_index;
  assign held_push_data.barrier    = alloc_seq_q[s2_host_q];

  // per-host tables
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic s2_mine;

    assign s2_mine      = (s2_host_q == HOST_W'(h));
    assign held_push[h] = s2_read && s2_hit_q && s2_mine;

    gdv_line_table u_line_table (
        .clk         (clk),
        .rst_n       (rst_n),
        .lookup_index(s1_line_index[h]),
        .lookup_banks(s1_line_banks[h]),
        .lookup_hit  (s1_line_hit[h]),
        .inc_valid   (s2_write && s2_mine),
        .inc_index   (s2_line_index_q),
        .inc_banks   (s2_line_banks_q),
        .dec_valid   (retire_valid[h]),
        .dec_index   (retire_state[h].line_index),
        .dec_banks   (retire_state[h].line_banks)
    );

    gdv_epoch_table u_epoch_table (
        .clk        (clk),
        .rst_n      (rst_n),
        .claim_valid(s1_close[h]),
        .claim_group(ingress_tracker_seg[h].group),
        .inc_valid  (s2_write && s2_mine && s2_seg_q.persistent),
        .inc_group  (s2_seg_q.group),
        .close_valid(s2_close && s2_mine),
        .close_group(s2_seg_q.group),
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
        .claim     (s1_read[h] && s1_line_hit[h]),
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
        if (s2_write && s2_mine) begin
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
      .claim_valid(s1_write),
      .alloc_valid(s2_write),
      .alloc_host (s2_host_q),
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
      .claim_valid(s1_read),
      .alloc_valid(s2_read),
      .alloc_host (s2_host_q),
      .alloc_index(rd_alloc_index),
      .free_valid (route_tracker_rd_free_valid),
      .free_index (route_tracker_rd_free_tracker),
      .can_alloc  (rd_can_alloc)
  );

  // write tracker order, state and retire
  gdv_wr_order #(
      .STATE_W(STATE_W)
  ) u_wr_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (s2_write),
      .alloc_host  (s2_host_q),
      .alloc_index (wr_alloc_index),
      .alloc_state (s2_state),
      .drop_valid  (sched_tracker_drop_valid),
      .drop_index  (sched_tracker_drop_tracker),
      .b_valid     (route_tracker_b_valid),
      .b_host      (route_tracker_b.host),
      .retire_valid(retire_valid),
      .retire_drop (retire_drop),
      .retire_index(retire_index),
      .retire_state(retire_bits)
  );

endmodule
