module gdv_regs_host
  import gdv_pkg::*;
#(
    parameter int unsigned HOST = 0
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      host_link_up,
    input  logic                                                      tracker_regs_op_valid,
    input  reg_op_t                                                   tracker_regs_op,
    output logic                                                      regs_tracker_op_afull,
    input  logic        [               WR_SEQ_W-1:0]                 tracker_regs_retire_seq,
    input  logic                                                      tracker_regs_mem_err,
    output logic                                                      regs_route_rsp_valid,
    output reg_rsp_t                                                  regs_route_rsp,
    output logic                                                      host_peer_db_set_valid,
    output logic        [                 HOST_W-1:0]                 host_peer_db_set_peer,
    output logic        [              DB_HOST_W-1:0]                 host_peer_db_set_bits,
    input  logic        [             REG_DATA_W-1:0]                 peer_host_db_set,
    output logic                                                      host_spad_wr_valid,
    output logic        [$clog2(NUM_SCRATCHPADS)-1:0]                 host_spad_wr_index,
    output logic        [             REG_DATA_W-1:0]                 host_spad_wr_data,
    input  logic        [        NUM_SCRATCHPADS-1:0][REG_DATA_W-1:0] spad_host_data,
    input  fault_rec_t                                                ingress_regs_fault_head,
    input  logic        [          FAULT_COUNT_W-1:0]                 ingress_regs_fault_count,
    input  logic                                                      ingress_regs_fault_drop,
    output logic                                                      regs_ingress_fault_pop,
    input  grp_state_t  [             NUM_GROUPS-1:0]                 flush_regs_grp_state,
    output logic                                                      regs_outbound_msg_valid,
    output logic        [               VECTOR_W-1:0]                 regs_outbound_msg_vector,
    input  logic                                                      outbound_regs_msg_ready,
    input  logic        [               VECTOR_W-1:0]                 outbound_regs_msix_vector,
    output msix_entry_t                                               regs_outbound_msix,
    input  logic                                                      outbound_regs_pba_set_valid,
    input  logic        [               VECTOR_W-1:0]                 outbound_regs_pba_set_vector,
    output logic                                                      regs_drain_busy
);

  localparam int unsigned SPAD_IDX_W = $clog2(NUM_SCRATCHPADS);
  localparam int unsigned DB_W = REG_DATA_W;
  localparam int unsigned DB_SET_SPAN_W = REG_WORD_LSB + HREG_PEER_SLOT_W;
  localparam int unsigned SPAD_SPAN_W = REG_WORD_LSB + SPAD_IDX_W;
  localparam int unsigned MSIX_SPAN_W = HREG_MSIX_REG_W + VECTOR_W;
  localparam int unsigned GRP_SPAN_W = HREG_GRP_REG_W + HREG_GRP_SLOT_W;
  localparam int unsigned FAULT_SPAN_W = REG_WORD_LSB + HREG_FAULT_WORD_W;
  localparam int unsigned MSIX_WORD_W = HREG_MSIX_REG_W - REG_WORD_LSB;

  typedef struct packed {
    logic [REG_DATA_W-1:0] addr_lo;
    logic [REG_DATA_W-1:0] addr_hi;
    logic [REG_DATA_W-1:0] data;
    logic                  masked;
  } msix_row_t;

  localparam logic [MSIX_WORD_W-1:0] MSIX_ADDR_LO_WORD = HREG_MSIX_ADDR_LO[HREG_MSIX_REG_W-1:REG_WORD_LSB];
  localparam logic [MSIX_WORD_W-1:0] MSIX_ADDR_HI_WORD = HREG_MSIX_ADDR_HI[HREG_MSIX_REG_W-1:REG_WORD_LSB];
  localparam logic [MSIX_WORD_W-1:0] MSIX_DATA_WORD = HREG_MSIX_DATA[HREG_MSIX_REG_W-1:REG_WORD_LSB];
  localparam logic [MSIX_WORD_W-1:0] MSIX_CTRL_WORD = HREG_MSIX_CTRL[HREG_MSIX_REG_W-1:REG_WORD_LSB];

  localparam logic [HREG_GRP_REG_W-1:0] GRP_RECORD_LO_REG = HREG_GRP_RECORD_LO[HREG_GRP_REG_W-1:0];
  localparam logic [HREG_GRP_REG_W-1:0] GRP_RECORD_HI_REG = HREG_GRP_RECORD_HI[HREG_GRP_REG_W-1:0];
  localparam logic [HREG_GRP_REG_W-1:0] GRP_COALESCE_REG = HREG_GRP_COALESCE[HREG_GRP_REG_W-1:0];
  localparam logic [HREG_GRP_REG_W-1:0] GRP_ERR_REG = HREG_GRP_ERR[HREG_GRP_REG_W-1:0];
  localparam logic [HREG_GRP_REG_W-1:0] GRP_SEQ_REG = HREG_GRP_SEQ[HREG_GRP_REG_W-1:0];

  localparam msix_row_t MSIX_ROW_RESET = '{addr_lo: '0, addr_hi: '0, data: '0, masked: 1'b1};

  // link fall, the file returns to reset values at the edge ending the fall cycle
  logic link_up_q;
  logic link_fall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= host_link_up;
    end
  end

  assign link_fall = link_up_q && !host_link_up;

  // register queue
  logic    queue_push;
  logic    queue_pop;
  logic    queue_empty;
  reg_op_t queue_head;
  logic    queue_full;
  logic [$clog2(REG_QUEUE_DEPTH+1)-1:0] queue_count;
  logic    unused_queue;

  assign queue_push = tracker_regs_op_valid && (tracker_regs_op.host == HOST_W'(HOST)) &&
      !tracker_regs_op.stale && host_link_up;

  // a link-down empties the queue, so ops accepted before it have no effect. The head sits in a
  // register, because its decode starts the register and doorbell paths.
  gdv_sched_queue #(
      .WIDTH     ($bits(reg_op_t)),
      .DEPTH     (REG_QUEUE_DEPTH),
      .AFULL_FREE(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!host_link_up),
      .push     (queue_push),
      .push_data(tracker_regs_op),
      .pop      (queue_pop),
      .head_data(queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .afull    (regs_tracker_op_afull),
      .count    (queue_count)
  );

  assign unused_queue = ^{queue_full, queue_count, queue_head.host, queue_head.stale};

  // drain status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_drain_busy <= 1'b0;
    end else begin
      regs_drain_busy <= !queue_empty;
    end
  end

  // head decode
  logic        [    REG_OFFSET_W-1:0] head_offset;
  logic                               head_is_db_set;
  logic                               head_is_spad;
  logic                               head_is_msix;
  logic                               head_is_grp;
  logic        [          HOST_W-1:0] head_peer;
  logic        [      SPAD_IDX_W-1:0] head_spad_index;
  logic        [        VECTOR_W-1:0] head_vector;
  logic        [     MSIX_WORD_W-1:0] head_msix_word;
  logic        [HREG_PEER_SLOT_W-1:0] head_peer_slot;
  logic        [ HREG_GRP_SLOT_W-1:0] head_group;
  logic        [  HREG_GRP_REG_W-1:0] head_grp_reg;
  fault_word_e                        head_fault_word;
  logic                               head_is_fault_head;
  logic                               head_peer_visible;
  logic                               head_barrier_met;
  logic                               head_exec;
  logic                               head_write;
  logic                               head_read;

  assign head_offset = queue_head.offset;
  assign head_peer_slot = head_offset[REG_WORD_LSB+:HREG_PEER_SLOT_W];
  assign head_is_db_set = (head_offset[REG_OFFSET_W-1:DB_SET_SPAN_W] == HREG_DB_SET[REG_OFFSET_W-1:DB_SET_SPAN_W]) &&
      (32'(head_peer_slot) < NUM_HOSTS);
  assign head_is_spad = (head_offset[REG_OFFSET_W-1:SPAD_SPAN_W] == HREG_SPAD[REG_OFFSET_W-1:SPAD_SPAN_W]);
  assign head_is_msix = (head_offset[REG_OFFSET_W-1:MSIX_SPAN_W] == HREG_MSIX_TABLE[REG_OFFSET_W-1:MSIX_SPAN_W]);
  assign head_is_grp = (head_offset[REG_OFFSET_W-1:GRP_SPAN_W] == HREG_GRP_BASE[REG_OFFSET_W-1:GRP_SPAN_W]);
  assign head_is_fault_head =
      (head_offset[REG_OFFSET_W-1:FAULT_SPAN_W] == HREG_FAULT_HEAD[REG_OFFSET_W-1:FAULT_SPAN_W]);
  assign head_peer = HOST_W'(head_peer_slot);
  assign head_spad_index = head_offset[REG_WORD_LSB+:SPAD_IDX_W];
  assign head_vector = head_offset[HREG_MSIX_REG_W+:VECTOR_W];
  assign head_msix_word = head_offset[HREG_MSIX_REG_W-1:REG_WORD_LSB];
  assign head_group = head_offset[HREG_GRP_REG_W+:HREG_GRP_SLOT_W];
  assign head_grp_reg = head_offset[HREG_GRP_REG_W-1:0];
  assign head_fault_word = fault_word_e'(head_offset[REG_WORD_LSB+:HREG_FAULT_WORD_W]);

  assign head_peer_visible = queue_head.write && (head_is_db_set || head_is_spad);
  assign head_barrier_met = seq_reached(tracker_regs_retire_seq, queue_head.barrier);
  assign head_exec = !queue_empty && host_link_up && (!head_peer_visible || head_barrier_met);
  assign head_write = head_exec && queue_head.write;
  assign head_read = head_exec && !queue_head.write;
  assign queue_pop = head_exec;

  // write strobes
  logic                  write_db_clr;
  logic                  write_mask_set;
  logic                  write_mask_clr;
  logic                  write_mem_err;
  logic                  write_fault_pop;
  logic                  write_fault_ovf;
  logic                  write_msix;
  logic [REG_DATA_W-1:0] head_wdata;

  assign head_wdata = queue_head.wdata;
  assign write_db_clr = head_write && (head_offset == HREG_DB_CLR);
  assign write_mask_set = head_write && (head_offset == HREG_DB_MASK_SET);
  assign write_mask_clr = head_write && (head_offset == HREG_DB_MASK_CLR);
  assign write_mem_err = head_write && (head_offset == HREG_MEM_ERR);
  assign write_fault_pop = head_write && (head_offset == HREG_FAULT_POP);
  assign write_fault_ovf = head_write && (head_offset == HREG_FAULT_OVF);
  assign write_msix = head_write && head_is_msix;

  // peer-visible writes
  assign host_peer_db_set_valid = head_write && head_is_db_set;
  assign host_peer_db_set_peer = head_peer;
  assign host_peer_db_set_bits = head_wdata[DB_HOST_W-1:0];
  assign host_spad_wr_valid = head_write && head_is_spad;
  assign host_spad_wr_index = head_spad_index;
  assign host_spad_wr_data = head_wdata;

  assign regs_ingress_fault_pop = write_fault_pop && (ingress_regs_fault_count != '0);

  // doorbell and mask
  logic [DB_W-1:0] db_q;
  logic [DB_W-1:0] db_mask_q;
  logic [DB_W-1:0] db_pending_q;
  logic [DB_W-1:0] db_pending;
  logic            db_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_q      <= '0;
      db_mask_q <= '1;
    end else if (link_fall) begin
      db_q      <= '0;
      db_mask_q <= '1;
    end else begin
      db_q <= (db_q & ~(write_db_clr ? head_wdata : '0)) | peer_host_db_set;
      if (write_mask_set) begin
        db_mask_q <= db_mask_q | head_wdata;
      end else if (write_mask_clr) begin
        db_mask_q <= db_mask_q & ~head_wdata;
      end
    end
  end

  // doorbell event on a newly unmasked set bit
  assign db_pending = db_q & ~db_mask_q;
  assign db_fire = (db_pending & ~db_pending_q) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_pending_q <= '0;
    end else if (link_fall) begin
      db_pending_q <= '0;
    end else begin
      db_pending_q <= db_pending;
    end
  end

  // sticky status
  logic mem_err_q;
  logic fault_ovf_q;
  logic fault_nonempty_q;
  logic fault_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_err_q        <= 1'b0;
      fault_ovf_q      <= 1'b0;
      fault_nonempty_q <= 1'b0;
    end else if (link_fall) begin
      mem_err_q        <= 1'b0;
      fault_ovf_q      <= 1'b0;
      fault_nonempty_q <= 1'b0;
    end else begin
      mem_err_q        <= tracker_regs_mem_err || (mem_err_q && !(write_mem_err && head_wdata[0]));
      fault_ovf_q      <= ingress_regs_fault_drop || (fault_ovf_q && !(write_fault_ovf && head_wdata[0]));
      fault_nonempty_q <= (ingress_regs_fault_count != '0);
    end
  end

  assign fault_fire = (ingress_regs_fault_count != '0) && !fault_nonempty_q;

  // msi-x table
  // ingress refuses an unaligned register offset, so the word index alone names each field of an entry
  msix_row_t [NUM_VECTORS-1:0] msix_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_q <= {NUM_VECTORS{MSIX_ROW_RESET}};
    end else if (link_fall) begin
      msix_q <= {NUM_VECTORS{MSIX_ROW_RESET}};
    end else if (write_msix) begin
      case (head_msix_word)
        MSIX_ADDR_LO_WORD: msix_q[head_vector].addr_lo <= {head_wdata[REG_DATA_W-1:MSIX_ADDR_LSB], MSIX_ADDR_LSB'(0)};
        MSIX_ADDR_HI_WORD: msix_q[head_vector].addr_hi <= head_wdata;
        MSIX_DATA_WORD: msix_q[head_vector].data <= head_wdata;
        MSIX_CTRL_WORD: msix_q[head_vector].masked <= head_wdata[0];
      endcase
    end
  end

  assign regs_outbound_msix.masked = msix_q[outbound_regs_msix_vector].masked;
  assign regs_outbound_msix.addr = {
    msix_q[outbound_regs_msix_vector].addr_hi, msix_q[outbound_regs_msix_vector].addr_lo
  };
  assign regs_outbound_msix.data = msix_q[outbound_regs_msix_vector].data;

  // message requests and pending bits
  logic [NUM_VECTORS-1:0] vector_masked;
  logic [NUM_VECTORS-1:0] fire_q;
  logic [NUM_VECTORS-1:0] fire_set;
  logic [NUM_VECTORS-1:0] pba_q;
  logic [NUM_VECTORS-1:0] pba_set;
  logic [NUM_VECTORS-1:0] msg_request;
  logic [NUM_VECTORS-1:0] msg_pick;
  logic [NUM_VECTORS-1:0] msg_taken;
  logic                   msg_valid_q;
  logic [   VECTOR_W-1:0] msg_vector_q;
  logic [   VECTOR_W-1:0] msg_pick_index;

  always_comb begin
    for (int v = 0; v < NUM_VECTORS; v++) begin
      vector_masked[v] = msix_q[v].masked;
    end
  end

  always_comb begin
    fire_set = '0;
    fire_set[VEC_DOORBELL] = db_fire;
    fire_set[VEC_FAULT] = fault_fire;
  end

  assign pba_set = outbound_regs_pba_set_valid ? (NUM_VECTORS'(1) << outbound_regs_pba_set_vector) : '0;
  assign msg_taken = (msg_valid_q && outbound_regs_msg_ready) ? (NUM_VECTORS'(1) << msg_vector_q) : '0;
  assign msg_request = fire_q | (pba_q & ~vector_masked);
  assign msg_pick = msg_request & ~(msg_request - 1'b1);

  always_comb begin
    msg_pick_index = '0;
    for (int v = 0; v < NUM_VECTORS; v++) begin
      if (msg_pick[v]) begin
        msg_pick_index = VECTOR_W'(v);
      end
    end
  end

  // a request stays set until outbound takes it, and a new event in that cycle wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q       <= '0;
      pba_q        <= '0;
      msg_valid_q  <= 1'b0;
      msg_vector_q <= '0;
    end else if (link_fall) begin
      fire_q       <= '0;
      pba_q        <= '0;
      msg_valid_q  <= 1'b0;
      msg_vector_q <= '0;
    end else begin
      fire_q <= (fire_q & ~msg_taken) | fire_set;
      pba_q  <= (pba_q & ~msg_taken) | pba_set;
      if (msg_valid_q) begin
        if (outbound_regs_msg_ready) begin
          msg_valid_q <= 1'b0;
        end
      end else if (msg_request != '0) begin
        msg_valid_q  <= 1'b1;
        msg_vector_q <= msg_pick_index;
      end
    end
  end

  assign regs_outbound_msg_valid  = msg_valid_q;
  assign regs_outbound_msg_vector = msg_vector_q;

  // read data
  logic        [REG_DATA_W-1:0] read_data;
  grp_state_t                   head_grp;
  msix_row_t                    head_msix;
  fault_info_t                  fault_info;

  assign head_grp  = flush_regs_grp_state[head_group[GROUP_W-1:0]];
  assign head_msix = msix_q[head_vector];

  always_comb begin
    fault_info       = '0;
    fault_info.id    = ingress_regs_fault_head.id;
    fault_info.len   = ingress_regs_fault_head.len;
    fault_info.bar   = ingress_regs_fault_head.bar;
    fault_info.write = ingress_regs_fault_head.write;
    fault_info.cause = ingress_regs_fault_head.cause;
    fault_info.size  = ingress_regs_fault_head.size;
    fault_info.burst = ingress_regs_fault_head.burst;
  end

  always_comb begin
    read_data = '0;
    if (head_is_spad) begin
      read_data = spad_host_data[head_spad_index];
    end else if (head_is_msix) begin
      case (head_msix_word)
        MSIX_ADDR_LO_WORD: read_data = head_msix.addr_lo;
        MSIX_ADDR_HI_WORD: read_data = head_msix.addr_hi;
        MSIX_DATA_WORD: read_data = head_msix.data;
        MSIX_CTRL_WORD: read_data = REG_DATA_W'(head_msix.masked);
      endcase
    end else if (head_is_grp) begin
      if (32'(head_group) < NUM_GROUPS) begin
        case (head_grp_reg)
          GRP_RECORD_LO_REG: read_data = {head_grp.record_addr[REG_DATA_W-1:RECORD_ADDR_LSB], RECORD_ADDR_LSB'(0)};
          GRP_RECORD_HI_REG: read_data = head_grp.record_addr[HOST_ADDR_W-1:REG_DATA_W];
          GRP_COALESCE_REG: read_data = REG_DATA_W'(head_grp.coalesce);
          GRP_ERR_REG: read_data = REG_DATA_W'(head_grp.err);
          GRP_SEQ_REG: read_data = {head_grp.seq_done, head_grp.seq_next};
          default: read_data = '0;
        endcase
      end
    end else if (head_is_fault_head) begin
      if (ingress_regs_fault_count != '0) begin
        case (head_fault_word)
          FAULT_WORD_ADDR_LO: read_data = ingress_regs_fault_head.addr[REG_DATA_W-1:0];
          FAULT_WORD_ADDR_HI: read_data = ingress_regs_fault_head.addr[HOST_ADDR_W-1:REG_DATA_W];
          FAULT_WORD_INFO: read_data = fault_info;
          default: read_data = '0;
        endcase
      end
    end else begin
      case (head_offset)
        HREG_ID: read_data = BLOCK_ID;
        HREG_HOST_INFO: read_data = REG_DATA_W'(HOST);
        HREG_MEM_ERR: read_data = REG_DATA_W'(mem_err_q);
        HREG_DB: read_data = db_q;
        HREG_DB_MASK: read_data = db_mask_q;
        HREG_FAULT_COUNT: read_data = REG_DATA_W'(ingress_regs_fault_count);
        HREG_FAULT_OVF: read_data = REG_DATA_W'(fault_ovf_q);
        HREG_MSIX_PBA: read_data = REG_DATA_W'(pba_q);
        default: read_data = '0;
      endcase
    end
  end

  // read response
  logic     rsp_valid_q;
  reg_rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= head_read;
    end
  end

  always_ff @(posedge clk) begin
    if (head_read) begin
      rsp_q.slot  <= queue_head.rd_slot;
      rsp_q.data  <= read_data;
      rsp_q.lane  <= head_offset[BEAT_LSB-1:REG_WORD_LSB];
      rsp_q.resp  <= RESP_OKAY;
      rsp_q.stale <= 1'b0;
    end
  end

  assign regs_route_rsp_valid = rsp_valid_q;
  assign regs_route_rsp = rsp_q;

endmodule
