module gdv_drain_log
  import gdv_pkg::*;
  import gdv_drain_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             seq_log_gather,
    input  logic                                             seq_log_open,
    input  logic                                             seq_log_enable,
    input  logic          [MEM_ADDR_W-1:DRAIN_LOG_ALIGN_LSB] seq_log_addr,
    input  drain_header_t                                    seq_log_header,
    output logic                                             log_seq_gather_last,
    output logic                                             log_seq_protected,
    output logic                                             log_seq_b_valid,
    output logic                                             log_seq_b_error,
    output logic          [                      HOST_W-1:0] drain_bridge_status_host,
    output logic          [                     GROUP_W-1:0] drain_bridge_status_group,
    input  drain_status_t                                    bridge_drain_status,
    output logic                                             log_awvalid,
    input  logic                                             log_awready,
    output logic          [              DRAIN_AXI_ID_W-1:0] log_awid,
    output logic          [                  MEM_ADDR_W-1:0] log_awaddr,
    output logic          [                   AXI_LEN_W-1:0] log_awlen,
    output logic          [                  AXI_SIZE_W-1:0] log_awsize,
    output logic          [                 AXI_BURST_W-1:0] log_awburst,
    output logic                                             log_awuser,
    output logic                                             log_wvalid,
    input  logic                                             log_wready,
    output logic          [                  MEM_DATA_W-1:0] log_wdata,
    output logic          [                  MEM_STRB_W-1:0] log_wstrb,
    output logic                                             log_wlast,
    input  logic                                             log_bvalid,
    output logic                                             log_bready,
    input  logic          [              DRAIN_AXI_ID_W-1:0] log_bid,
    input  logic          [                  AXI_RESP_W-1:0] log_bresp
);

  localparam int unsigned STEP_W = $clog2(DRAIN_GATHER_CYCLES);
  localparam int unsigned WORD_W = MEM_DATA_W / DRAIN_LOG_WORDS;
  localparam int unsigned ADDR_HIGH_W = MEM_ADDR_W - DRAIN_LOG_ALIGN_LSB;

  if ((NUM_HOSTS > DRAIN_LOG_HOSTS) || (NUM_GROUPS > DRAIN_LOG_GROUPS) || (HOST_TRK_COUNT_W > DRAIN_LOG_TRACKERS_W))
  begin : g_size_check
    $error("the build has more hosts, groups or trackers than the drain log holds");
  end

  // gather steps, entry i presented at step i and taken at step i plus the status latency
  logic [       STEP_W-1:0] step_q;
  logic                     gather_last;
  logic                     take;
  logic [DRAIN_ENTRY_W-1:0] take_entry;

  assign gather_last = seq_log_gather && (step_q == STEP_W'(DRAIN_GATHER_CYCLES - 1));
  assign take        = seq_log_gather && (step_q >= STEP_W'(DRAIN_STATUS_LATENCY));
  assign take_entry  = DRAIN_ENTRY_W'(step_q - STEP_W'(DRAIN_STATUS_LATENCY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (seq_log_gather && !gather_last) begin
      step_q <= step_q + 1'b1;
    end else if (gather_last) begin
      step_q <= '0;
    end
  end

  // the index comes straight from the step register, and steps past the last entry present harmless indices
  assign drain_bridge_status_host  = step_q[DRAIN_ENTRY_W-1:GROUP_W];
  assign drain_bridge_status_group = step_q[GROUP_W-1:0];

  // gathered entries
  logic [DRAIN_ENTRIES-1:0][          WORD_W-1:0] grp_seq_q;
  logic [DRAIN_ENTRIES-1:0][          WORD_W-1:0] grp_seq_d;
  logic [DRAIN_ENTRIES-1:0]                       last_error_q;
  logic [DRAIN_ENTRIES-1:0]                       last_error_d;
  logic [DRAIN_ENTRIES-1:0]                       pending_q;
  logic [DRAIN_ENTRIES-1:0]                       pending_d;
  logic [    NUM_HOSTS-1:0][HOST_TRK_COUNT_W-1:0] trackers_q;
  logic [    NUM_HOSTS-1:0][HOST_TRK_COUNT_W-1:0] trackers_d;
  logic [    NUM_HOSTS-1:0]                       busy_q;
  logic [    NUM_HOSTS-1:0]                       busy_d;

  // a host's tracker count and busy bit are those of its last group's entry
  always_comb begin
    grp_seq_d    = grp_seq_q;
    last_error_d = last_error_q;
    pending_d    = pending_q;
    trackers_d   = trackers_q;
    busy_d       = busy_q;
    if (take) begin
      grp_seq_d[take_entry] = {bridge_drain_status.seq_completed, bridge_drain_status.seq_assigned};
      last_error_d[take_entry] = bridge_drain_status.last_error;
      pending_d[take_entry] = bridge_drain_status.error_pending;
      trackers_d[take_entry[DRAIN_ENTRY_W-1:GROUP_W]] = bridge_drain_status.trackers;
      busy_d[take_entry[DRAIN_ENTRY_W-1:GROUP_W]] = bridge_drain_status.busy;
    end
  end

  // the flags feed done and ok, so they are reset, while the sequences are data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_error_q <= '0;
      pending_q    <= '0;
      trackers_q   <= '0;
      busy_q       <= '0;
    end else if (take) begin
      last_error_q <= last_error_d;
      pending_q    <= pending_d;
      trackers_q   <= trackers_d;
      busy_q       <= busy_d;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      grp_seq_q <= grp_seq_d;
    end
  end

  assign log_seq_protected = seq_log_header.clean && (pending_d == '0);

  // causes as they stand at the end of gather
  drain_cause_t cause_q;
  drain_cause_t cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q <= '0;
    end else if (gather_last) begin
      cause_q <= seq_log_header.cause;
    end
  end

  assign cause = gather_last ? seq_log_header.cause : cause_q;

  // beat images, built from the next state so that the last entry taken joins the first beat
  logic [MEM_DATA_W-1:0] beat0;
  logic [MEM_DATA_W-1:0] beat1;
  logic [    WORD_W-1:0] flags;
  logic [    WORD_W-1:0] errors;
  logic [    WORD_W-1:0] trackers;
  logic [    WORD_W-1:0] busy;

  always_comb begin
    flags                       = '0;
    flags[LOG_FLAG_CAUSE_PF]    = cause.power_fail;
    flags[LOG_FLAG_CAUSE_START] = cause.start;
    flags[LOG_FLAG_CLEAN]       = seq_log_header.clean;
    flags[LOG_FLAG_TIMEOUT]     = seq_log_header.timeout;
    flags[LOG_FLAG_PROTECTED]   = log_seq_protected;

    errors                      = '0;
    trackers                    = '0;
    busy                        = '0;
    beat1                       = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        errors[h*DRAIN_LOG_GROUPS+g] = last_error_d[h*NUM_GROUPS+g];
        errors[DRAIN_LOG_PENDING_LSB+h*DRAIN_LOG_GROUPS+g] = pending_d[h*NUM_GROUPS+g];
        beat1[(h*DRAIN_LOG_GROUPS+g)*WORD_W+:WORD_W] = grp_seq_d[h*NUM_GROUPS+g];
      end
      trackers[h*DRAIN_LOG_TRACKERS_W+:DRAIN_LOG_TRACKERS_W] = DRAIN_LOG_TRACKERS_W'(trackers_d[h]);
      busy[h] = busy_d[h];
    end

    beat0 = '0;
    beat0[LOG_WORD_SIGNATURE*WORD_W+:WORD_W] = DRAIN_LOG_SIGNATURE;
    beat0[LOG_WORD_ID*WORD_W+:WORD_W] = seq_log_header.log_id;
    beat0[LOG_WORD_COUNT*WORD_W+:WORD_W] = WORD_W'(seq_log_header.count);
    beat0[LOG_WORD_FLAGS*WORD_W+:WORD_W] = flags;
    beat0[LOG_WORD_ACK_TIME*WORD_W+:WORD_W] = seq_log_header.ack_time;
    beat0[LOG_WORD_QUIESCE_TIME*WORD_W+:WORD_W] = seq_log_header.quiesce_time;
    beat0[LOG_WORD_ERRORS*WORD_W+:WORD_W] = errors;
    beat0[LOG_WORD_TRACKERS*WORD_W+:WORD_W] = trackers;
    beat0[LOG_WORD_BUSY*WORD_W+:WORD_W] = busy;
  end

  // offer, once the channels hold nothing of an earlier burst and no earlier burst of this id still owes its b
  logic                      aw_valid_q;
  logic                      w_valid_q;
  logic                      w_last_q;
  logic                      wait_q;
  logic                      offered_q;
  logic [DRAIN_AXI_ID_W-1:0] aw_id_q;
  logic [DRAIN_AXI_ID_W-1:0] offer_id;
  logic                      channels_busy;
  logic                      channels_free;
  logic                      id_owed;
  logic                      offer_want;
  logic                      beats_load;
  logic                      offer;
  logic                      aw_take;
  logic                      w_take;

  assign offer_id      = seq_log_header.count[DRAIN_AXI_ID_W-1:0];
  assign aw_take       = aw_valid_q && log_awready;
  assign w_take        = w_valid_q && log_wready;
  assign channels_busy = aw_valid_q || w_valid_q;
  assign channels_free = (!aw_valid_q || log_awready) && (!w_valid_q || (log_wready && w_last_q));
  assign offer_want    = (gather_last && seq_log_enable) || (wait_q && seq_log_open);
  assign beats_load    = offer_want && channels_free;
  assign offer         = beats_load && !id_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q    <= 1'b0;
      offered_q <= 1'b0;
    end else begin
      wait_q <= offer_want && !offer;
      if (offer || gather_last) begin
        offered_q <= offer;
      end
    end
  end

  // b owed per id, from the offer to the first b of that id after the burst's aw and last w. A b that comes while
  // the burst of its id is still in the channels clears nothing, because that burst has not been accepted yet.
  logic [DRAIN_AXI_IDS-1:0] owed_q;
  logic [DRAIN_AXI_IDS-1:0] owed_d;
  logic                     b_clears;

  assign b_clears = log_bvalid && !(channels_busy && (log_bid == aw_id_q));
  assign id_owed  = owed_q[offer_id] && !(b_clears && (log_bid == offer_id));

  always_comb begin
    owed_d = owed_q;
    if (b_clears) begin
      owed_d[log_bid] = 1'b0;
    end
    if (offer) begin
      owed_d[offer_id] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  // address channel
  logic [ADDR_HIGH_W-1:0] aw_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (offer || aw_take) begin
      aw_valid_q <= offer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_id_q   <= '0;
      aw_addr_q <= '0;
    end else if (offer) begin
      aw_id_q   <= offer_id;
      aw_addr_q <= seq_log_addr;
    end
  end

  // data channel, the second beat waits in its own register
  logic [MEM_DATA_W-1:0] w_data_q;
  logic [MEM_DATA_W-1:0] w_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else if (offer) begin
      w_valid_q <= 1'b1;
      w_last_q  <= 1'b0;
    end else if (w_take) begin
      w_valid_q <= !w_last_q;
      w_last_q  <= 1'b1;
    end
  end

  // the beats also load while the offer waits for an owed b, once the earlier burst has left the channels, to keep
  // the b decode off the enables of the beat registers
  always_ff @(posedge clk) begin
    if (beats_load) begin
      w_data_q <= beat0;
      w_next_q <= beat1;
    end else if (w_take && !w_last_q) begin
      w_data_q <= w_next_q;
    end
  end

  // response, ready from a register of its own, so that no reset net reaches the port
  logic bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign log_bready = bready_q;

  // the first b of this drain's id once its burst has been accepted
  logic burst_accepted;

  assign burst_accepted      = offered_q && !channels_busy;
  assign log_seq_b_valid     = log_bvalid && burst_accepted && (log_bid == aw_id_q);
  assign log_seq_b_error     = (log_bresp != RESP_OKAY);
  assign log_seq_gather_last = gather_last;

  assign log_awvalid         = aw_valid_q;
  assign log_awid            = aw_id_q;
  assign log_awaddr          = {aw_addr_q, DRAIN_LOG_ALIGN_LSB'(0)};
  assign log_awlen           = AXI_LEN_W'(DRAIN_LOG_BEATS - 1);
  assign log_awsize          = MEM_AXI_SIZE;
  assign log_awburst         = AXI_BURST_INCR;
  assign log_awuser          = 1'b1;
  assign log_wvalid          = w_valid_q;
  assign log_wdata           = w_data_q;
  assign log_wstrb           = '1;
  assign log_wlast           = w_last_q;

endmodule
