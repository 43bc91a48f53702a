module gdv_flush
  import gdv_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic        [NUM_HOSTS-1:0]                                 host_link_up,
    input  logic                                                        tracker_flush_op_valid,
    input  flush_op_t                                                   tracker_flush_op,
    input  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy,
    input  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err,
    input  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 tracker_flush_grp_err_set,
    input  logic        [NUM_HOSTS-1:0]                                 ingress_flush_clear_mark,
    input  logic        [NUM_HOSTS-1:0][   GROUP_W-1:0]                 ingress_flush_clear_group,
    output logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_tracker_epoch_free,
    output logic        [NUM_HOSTS-1:0]                                 flush_route_rsp_valid,
    output reg_rsp_t    [NUM_HOSTS-1:0]                                 flush_route_rsp,
    output grp_state_t  [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_regs_grp_state,
    output logic        [NUM_HOSTS-1:0]                                 flush_outbound_rec_valid,
    output record_req_t [NUM_HOSTS-1:0]                                 flush_outbound_rec,
    input  logic        [NUM_HOSTS-1:0]                                 outbound_flush_rec_ready,
    output logic                                                        flush_drain_idle,
    output logic        [NUM_HOSTS-1:0]                                 flush_drain_busy,
    output logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_drain_last_err
);

  localparam int unsigned GRP_REG_W = HREG_GRP_REG_W;
  localparam int unsigned LANE_W = BLOCK_LSB - BEAT_LSB;

  // a host's marked clears sit in its stream entries, the stream output, stage 2 of the ordering
  // point or the op register here
  localparam int unsigned MARK_DEPTH = gdv_ingress_pkg::STREAM_DEPTH + 3;

  function automatic logic [LANE_W-1:0] sync_lane(input int unsigned group);
    return LANE_W'((HREG_FLUSH_SYNC + REG_OFFSET_W'(group << REG_WORD_LSB)) >> REG_WORD_LSB);
  endfunction

  // op stage
  logic                                                         op_valid_q;
  flush_op_t                                                    op_q;
  logic                                                         op_stale;
  logic                                                         op_is_ring;
  logic                                                         op_is_grp_write;
  logic        [GRP_REG_W-1:0]                                  op_grp_reg;

  // per ring
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_insert;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_clear;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_clear_err;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_sync_ready;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_sync_grant;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_head_err;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_complete;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_complete_join;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][FLUSH_TAG_W-1:0] ring_complete_tag;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][FLUSH_SEQ_W-1:0] ring_complete_seq;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][  RD_SLOT_W-1:0] ring_complete_rd_slot;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_grp_err;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][FLUSH_SEQ_W-1:0] ring_seq_next;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][FLUSH_SEQ_W-1:0] ring_seq_done;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  ring_empty;

  // per batch
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  batch_stall;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  batch_join;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  batch_take;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  batch_record_valid;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][FLUSH_TAG_W-1:0] batch_record_tag;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][FLUSH_SEQ_W-1:0] batch_record_seq;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  batch_record_err;

  // record address and coalescing
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][HOST_ADDR_W-1:0] record_addr_q;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0][ COALESCE_W-1:0] coalesce_q;

  // per host outputs
  logic        [NUM_HOSTS-1:0]                                  rsp_valid_q;
  reg_rsp_t    [NUM_HOSTS-1:0]                                  rsp_q;
  logic        [NUM_HOSTS-1:0]                                  rec_valid_q;
  record_req_t [NUM_HOSTS-1:0]                                  rec_q;
  logic        [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                  epoch_free_q;

  // op register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= tracker_flush_op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tracker_flush_op_valid) begin
      op_q <= tracker_flush_op;
    end
  end

  // op decode
  assign op_stale        = op_q.stale || !host_link_up[op_q.host];
  assign op_is_ring      = op_valid_q && ((op_q.op == SEG_FLUSH) || (op_q.op == SEG_SYNC));
  assign op_is_grp_write = op_valid_q && (op_q.op == SEG_GRP_WRITE) && !op_stale;
  assign op_grp_reg      = op_q.reg_offset[GRP_REG_W-1:0];

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        ring_insert[h][g] = op_is_ring && (op_q.host == HOST_W'(h)) && (op_q.group == GROUP_W'(g));
        ring_clear[h][g]  = op_is_grp_write
                         && (op_grp_reg == HREG_GRP_ERR[GRP_REG_W-1:0])
                         && op_q.reg_wdata[0]
                         && (op_q.host == HOST_W'(h))
                         && (op_q.group == GROUP_W'(g));
      end
    end
  end

  // group registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_addr_q <= '0;
      coalesce_q    <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (!host_link_up[h]) begin
            record_addr_q[h][g] <= '0;
            coalesce_q[h][g]    <= '0;
          end else if (op_is_grp_write && (op_q.host == HOST_W'(h)) && (op_q.group == GROUP_W'(g))) begin
            if (op_grp_reg == HREG_GRP_RECORD_LO[GRP_REG_W-1:0]) begin
              record_addr_q[h][g][REG_DATA_W-1:0] <= {
                op_q.reg_wdata[REG_DATA_W-1:RECORD_ADDR_LSB], RECORD_ADDR_LSB'(0)
              };
            end
            if (op_grp_reg == HREG_GRP_RECORD_HI[GRP_REG_W-1:0]) begin
              record_addr_q[h][g][HOST_ADDR_W-1:REG_DATA_W] <= op_q.reg_wdata;
            end
            if (op_grp_reg == HREG_GRP_COALESCE[GRP_REG_W-1:0]) begin
              coalesce_q[h][g] <= op_q.reg_wdata[COALESCE_W-1:0];
            end
          end
        end
      end
    end
  end

  // errors since each marked clear's w beat. The mark and the error set both come one cycle after
  // their handshakes at the ports, so they line up with no delay here.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_mark
    gdv_flush_mark #(
        .DEPTH(MARK_DEPTH)
    ) u_mark (
        .clk       (clk),
        .rst_n     (rst_n),
        .link_up   (host_link_up[h]),
        .mark      (ingress_flush_clear_mark[h]),
        .mark_group(ingress_flush_clear_group[h]),
        .err_set   (tracker_flush_grp_err_set[h]),
        .take      (ring_clear[h]),
        .take_err  (ring_clear_err[h])
    );
  end

  // rings and batches
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      gdv_flush_ring u_ring (
          .clk             (clk),
          .rst_n           (rst_n),
          .link_up         (host_link_up[h]),
          .insert_valid    (ring_insert[h][g]),
          .insert_sync     (op_q.op == SEG_SYNC),
          .insert_epoch    (op_q.epoch),
          .insert_tag      (op_q.tag),
          .insert_rd_slot  (op_q.rd_slot),
          .insert_stale    (op_stale),
          .clear_valid     (ring_clear[h][g]),
          .clear_err       (ring_clear_err[h][g]),
          .epoch_busy      (tracker_flush_epoch_busy[h][g]),
          .epoch_err       (tracker_flush_epoch_err[h][g]),
          .grp_err_set     (tracker_flush_grp_err_set[h][g]),
          .sync_grant      (ring_sync_grant[h][g]),
          .batch_stall     (batch_stall[h][g]),
          .head_sync_ready (ring_sync_ready[h][g]),
          .head_err        (ring_head_err[h][g]),
          .complete        (ring_complete[h][g]),
          .complete_join   (ring_complete_join[h][g]),
          .complete_tag    (ring_complete_tag[h][g]),
          .complete_seq    (ring_complete_seq[h][g]),
          .complete_rd_slot(ring_complete_rd_slot[h][g]),
          .grp_err         (ring_grp_err[h][g]),
          .seq_next        (ring_seq_next[h][g]),
          .seq_done        (ring_seq_done[h][g]),
          .empty           (ring_empty[h][g])
      );

      assign batch_join[h][g] = ring_complete_join[h][g];

      gdv_flush_batch u_batch (
          .clk         (clk),
          .rst_n       (rst_n),
          .link_up     (host_link_up[h]),
          .coalesce    (coalesce_q[h][g]),
          .head_err    (ring_head_err[h][g]),
          .stall       (batch_stall[h][g]),
          .join_valid  (batch_join[h][g]),
          .join_tag    (ring_complete_tag[h][g]),
          .join_seq    (ring_complete_seq[h][g]),
          .take        (batch_take[h][g]),
          .record_valid(batch_record_valid[h][g]),
          .record_tag  (batch_record_tag[h][g]),
          .record_seq  (batch_record_seq[h][g]),
          .record_err  (batch_record_err[h][g])
      );

      assign flush_regs_grp_state[h][g] = '{
              record_addr: record_addr_q[h][g],
              coalesce: coalesce_q[h][g],
              err: ring_grp_err[h][g],
              seq_next: ring_seq_next[h][g],
              seq_done: ring_seq_done[h][g]
          };
    end
  end

  // per host response and record ports
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_port
    logic        [NUM_GROUPS-1:0] sync_grant;
    logic        [NUM_GROUPS-1:0] rec_grant;
    logic                         rec_load;
    logic                         rsp_load;
    reg_rsp_t                     rsp_d;
    record_req_t                  rec_d;

    // one flush_sync answer per cycle
    gdv_rr_arb #(
        .N(NUM_GROUPS)
    ) u_sync_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (ring_sync_ready[h]),
        .advance(1'b1),
        .grant  (sync_grant)
    );

    assign ring_sync_grant[h] = sync_grant;
    assign rsp_load           = |(ring_sync_ready[h] & sync_grant);

    always_comb begin
      rsp_d = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (sync_grant[g]) begin
          rsp_d.slot = ring_complete_rd_slot[h][g];
          rsp_d.data = {
            {(REG_DATA_W - 8 - FLUSH_SEQ_W) {1'b0}},
            ring_head_err[h][g] ? FLUSH_ERROR : FLUSH_OK,
            ring_complete_seq[h][g]
          };
          rsp_d.lane = sync_lane(g);
        end
      end
      rsp_d.resp  = RESP_OKAY;
      rsp_d.stale = 1'b0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_valid_q[h] <= 1'b0;
      end else begin
        rsp_valid_q[h] <= rsp_load && host_link_up[h];
      end
    end

    always_ff @(posedge clk) begin
      if (rsp_load) begin
        rsp_q[h] <= rsp_d;
      end
    end

    // one record request at a time to outbound
    assign rec_load = host_link_up[h]
                   && (batch_record_valid[h] != '0)
                   && (!rec_valid_q[h] || outbound_flush_rec_ready[h]);

    gdv_rr_arb #(
        .N(NUM_GROUPS)
    ) u_rec_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (batch_record_valid[h]),
        .advance(rec_load),
        .grant  (rec_grant)
    );

    assign batch_take[h] = rec_load ? rec_grant : '0;

    always_comb begin
      rec_d = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (rec_grant[g]) begin
          rec_d.addr   = record_addr_q[h][g];
          rec_d.tag    = batch_record_tag[h][g];
          rec_d.seq    = batch_record_seq[h][g];
          rec_d.status = batch_record_err[h][g] ? FLUSH_ERROR : FLUSH_OK;
          rec_d.group  = GROUP_W'(g);
        end
      end
    end

    // a link-down withdraws the request, as outbound drops it anyway
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rec_valid_q[h] <= 1'b0;
      end else if (!host_link_up[h]) begin
        rec_valid_q[h] <= 1'b0;
      end else if (rec_load) begin
        rec_valid_q[h] <= 1'b1;
      end else if (outbound_flush_rec_ready[h]) begin
        rec_valid_q[h] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (rec_load) begin
        rec_q[h] <= rec_d;
      end
    end
  end

  // epoch release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_free_q <= '0;
    end else begin
      epoch_free_q <= ring_complete;
    end
  end

  // status of the last completed flush, kept over a link-down as the sequence numbers are
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_drain_last_err <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (ring_complete[h][g]) begin
            flush_drain_last_err[h][g] <= ring_head_err[h][g];
          end
        end
      end
    end
  end

  // every assigned sequence completed and no op on its way to a ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_drain_idle <= 1'b1;
      flush_drain_busy <= '0;
    end else begin
      flush_drain_idle <= !op_valid_q && (ring_empty == '1);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        flush_drain_busy[h] <= op_valid_q && (op_q.host == HOST_W'(h));
      end
    end
  end

  assign flush_tracker_epoch_free = epoch_free_q;
  assign flush_route_rsp_valid    = rsp_valid_q & host_link_up;
  assign flush_route_rsp          = rsp_q;
  assign flush_outbound_rec_valid = rec_valid_q;
  assign flush_outbound_rec       = rec_q;

endmodule
