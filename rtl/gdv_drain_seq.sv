module gdv_drain_seq
  import gdv_pkg::*;
  import gdv_drain_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             trigger_pf_request,
    input  logic                                             regs_seq_start,
    input  logic                                             regs_seq_release,
    input  drain_cfg_t                                       regs_seq_cfg,
    output logic                                             drain_bridge_quiesce_req,
    input  logic                                             bridge_drain_quiesce_ack,
    input  logic                                             log_seq_gather_last,
    input  logic                                             log_seq_protected,
    input  logic                                             log_seq_b_valid,
    input  logic                                             log_seq_b_error,
    output logic                                             seq_log_gather,
    output logic                                             seq_log_open,
    output logic                                             seq_log_enable,
    output logic          [MEM_ADDR_W-1:DRAIN_LOG_ALIGN_LSB] seq_log_addr,
    output drain_header_t                                    seq_log_header,
    output drain_state_e                                     seq_regs_state,
    output drain_cause_t                                     seq_regs_cause,
    output logic                                             seq_regs_clean,
    output logic          [               DRAIN_COUNT_W-1:0] seq_regs_count,
    output logic          [                DRAIN_TIME_W-1:0] seq_regs_ack_time,
    output logic          [                DRAIN_TIME_W-1:0] seq_regs_done_time,
    output logic          [                DRAIN_EVENTS-1:0] seq_regs_event,
    output logic                                             drain_done,
    output logic                                             drain_ok
);

  drain_state_e                     state_q;
  drain_state_e                     state_d;
  logic                             request_q;
  drain_cfg_t                       cfg_q;
  logic         [DRAIN_LIMIT_W-1:0] remaining_inv_q;
  logic                             expired_q;
  logic         [ DRAIN_TIME_W-1:0] elapsed_q;
  logic         [DRAIN_COUNT_W-1:0] count_q;
  drain_cause_t                     cause_q;
  drain_cause_t                     cause_d;
  logic                             clean_q;
  logic                             timeout_q;
  logic         [ DRAIN_TIME_W-1:0] ack_time_q;
  logic         [ DRAIN_TIME_W-1:0] done_time_q;
  logic                             done_q;
  logic                             ok_q;
  logic                             done_event_q;

  // state decode
  logic                             idle;
  logic                             quiescing;
  logic                             gathering;
  logic                             logging;
  logic                             done_wait;
  logic                             running;

  assign idle      = (state_q == DRAIN_IDLE);
  assign quiescing = (state_q == DRAIN_QUIESCE);
  assign gathering = (state_q == DRAIN_GATHER);
  assign logging   = (state_q == DRAIN_LOG);
  assign done_wait = (state_q == DRAIN_DONE);
  assign running   = quiescing || gathering || logging;

  // steps
  logic trigger;
  logic quiesce_end;
  logic quiesce_clean;
  logic log_start;
  logic log_end;
  logic log_ok;
  logic done_start;
  logic release_start;

  assign trigger       = idle && (trigger_pf_request || regs_seq_start);
  assign quiesce_clean = quiescing && !expired_q && bridge_drain_quiesce_ack;
  assign quiesce_end   = quiescing && (expired_q || bridge_drain_quiesce_ack);
  assign log_start     = gathering && log_seq_gather_last && cfg_q.log_enable;
  assign log_end       = logging && (expired_q || log_seq_b_valid);
  assign log_ok        = logging && !expired_q && log_seq_b_valid && !log_seq_b_error;
  assign done_start    = (gathering && log_seq_gather_last && !cfg_q.log_enable) || log_end;
  assign release_start = done_wait && regs_seq_release;

  always_comb begin
    state_d = state_q;
    case (state_q)
      DRAIN_IDLE: begin
        if (trigger) begin
          state_d = DRAIN_QUIESCE;
        end
      end
      DRAIN_QUIESCE: begin
        if (quiesce_end) begin
          state_d = DRAIN_GATHER;
        end
      end
      DRAIN_GATHER: begin
        if (log_start) begin
          state_d = DRAIN_LOG;
        end else if (done_start) begin
          state_d = DRAIN_DONE;
        end
      end
      DRAIN_LOG: begin
        if (log_end) begin
          state_d = DRAIN_DONE;
        end
      end
      DRAIN_DONE: begin
        if (release_start) begin
          state_d = DRAIN_RELEASE;
        end
      end
      DRAIN_RELEASE: begin
        if (!bridge_drain_quiesce_ack) begin
          state_d = DRAIN_IDLE;
        end
      end
      default: state_d = DRAIN_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DRAIN_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // request, high from the trigger to an accepted release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
    end else if (trigger || release_start) begin
      request_q <= trigger;
    end
  end

  // configuration and count of this drain. The next count is kept beside the count so that the trigger only
  // selects it.
  logic [DRAIN_COUNT_W-1:0] count_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q   <= '0;
      count_q <= '0;
    end else if (trigger) begin
      cfg_q   <= regs_seq_cfg;
      count_q <= count_next_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_next_q <= DRAIN_COUNT_W'(1);
    end else if (trigger) begin
      count_next_q <= count_next_q + 1'b1;
    end
  end

  // causes, a warning passing the filter before done adds the power-fail cause
  always_comb begin
    cause_d = cause_q;
    if (trigger) begin
      cause_d.power_fail = trigger_pf_request;
      cause_d.start      = regs_seq_start;
    end else if (running && trigger_pf_request) begin
      cause_d.power_fail = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q <= '0;
    end else if (trigger || running) begin
      cause_q <= cause_d;
    end
  end

  // one counter serves the quiesce limit and then the log limit, and runs only in quiesce and log, which alone read
  // it. It holds the complement of the cycles left and counts up, because an enabled decrement is built as a full
  // adder chain that misses the clock, while an enabled increment is not. Its end is registered beside it to keep
  // the compare out of the carry chain.
  logic [DRAIN_LIMIT_W-1:0] remaining_inv_next;

  assign remaining_inv_next = remaining_inv_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_inv_q <= '1;
      expired_q       <= 1'b0;
    end else if (trigger) begin
      remaining_inv_q <= ~regs_seq_cfg.drain_limit;
      expired_q       <= (regs_seq_cfg.drain_limit == '0);
    end else if (log_start) begin
      remaining_inv_q <= ~cfg_q.log_limit;
      expired_q       <= (cfg_q.log_limit == '0);
    end else if (quiescing || logging) begin
      remaining_inv_q <= remaining_inv_next;
      expired_q       <= (remaining_inv_q == ~DRAIN_LIMIT_W'(1));
    end
  end

  // cycles from the first request cycle
  logic [DRAIN_TIME_W-1:0] elapsed_next;

  assign elapsed_next = elapsed_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
    end else if (trigger) begin
      elapsed_q <= '0;
    end else if (running) begin
      elapsed_q <= elapsed_next;
    end
  end

  // quiesce result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_q    <= 1'b0;
      timeout_q  <= 1'b0;
      ack_time_q <= '0;
    end else if (trigger) begin
      clean_q   <= 1'b0;
      timeout_q <= 1'b0;
    end else if (quiesce_end) begin
      clean_q    <= quiesce_clean;
      timeout_q  <= !quiesce_clean;
      ack_time_q <= quiesce_clean ? elapsed_q : DRAIN_TIME_NONE;
    end
  end

  // done and ok, low again from the cycle after an accepted release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      ok_q   <= 1'b0;
    end else if (done_start) begin
      done_q <= 1'b1;
      ok_q   <= log_seq_protected && (log_ok || !cfg_q.log_enable);
    end else if (release_start) begin
      done_q <= 1'b0;
      ok_q   <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_time_q <= '0;
    end else if (done_start) begin
      done_time_q <= elapsed_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_event_q <= 1'b0;
    end else begin
      done_event_q <= done_start;
    end
  end

  // status events
  always_comb begin
    seq_regs_event                    = '0;
    seq_regs_event[EVENT_DONE]        = done_event_q;
    seq_regs_event[EVENT_TIMEOUT]     = quiesce_end && !quiesce_clean;
    seq_regs_event[EVENT_LOG_ERR]     = logging && !expired_q && log_seq_b_valid && log_seq_b_error;
    seq_regs_event[EVENT_LOG_TIMEOUT] = logging && expired_q;
  end

  // to the log, which takes the causes in the last gather cycle, with a cause added in that cycle
  assign seq_log_gather = gathering;
  assign seq_log_open = logging && !expired_q;
  assign seq_log_enable = cfg_q.log_enable;
  assign seq_log_addr = cfg_q.log_addr;
  assign seq_log_header = '{
          log_id: cfg_q.log_id,
          count: count_q,
          cause: '{start: cause_q.start, power_fail: cause_q.power_fail || trigger_pf_request},
          clean: clean_q,
          timeout: timeout_q,
          ack_time: ack_time_q,
          quiesce_time: timeout_q ? DRAIN_TIME_W'(cfg_q.drain_limit) : ack_time_q
      };

  assign drain_bridge_quiesce_req = request_q;
  assign seq_regs_state = state_q;
  assign seq_regs_cause = cause_q;
  assign seq_regs_clean = clean_q;
  assign seq_regs_count = count_q;
  assign seq_regs_ack_time = ack_time_q;
  assign seq_regs_done_time = done_time_q;
  assign drain_done = done_q;
  assign drain_ok = ok_q;

endmodule
