module gdv_drain_chk
  import gdv_pkg::*;
  import gdv_drain_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                rst_sync_n,
    input logic                                apb_psel,
    input logic                                apb_penable,
    input logic                                apb_pwrite,
    input logic         [DRAIN_APB_ADDR_W-1:0] apb_paddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the RELEASE bit is followed here
    input logic         [      APB_DATA_W-1:0] apb_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                apb_pready,
    input logic                                apb_pslverr,
    input logic                                drain_bridge_quiesce_req,
    input logic                                bridge_drain_quiesce_ack,
    input logic                                log_awvalid,
    input logic                                log_awready,
    input logic         [  DRAIN_AXI_ID_W-1:0] log_awid,
    input logic         [      MEM_ADDR_W-1:0] log_awaddr,
    input logic                                log_wvalid,
    input logic                                log_wready,
    input logic         [      MEM_DATA_W-1:0] log_wdata,
    input logic                                log_wlast,
    input logic                                log_bvalid,
    input logic                                log_bready,
    input logic         [  DRAIN_AXI_ID_W-1:0] log_bid,
    input logic                                drain_done,
    input logic                                drain_ok,
    input logic                                drain_irq,
    input logic                                trigger_pf_request,
    input logic                                trigger_regs_glitch,
    input logic                                trigger_regs_pf_ignored,
    input logic         [  DRAIN_GLITCH_W-1:0] trigger_regs_glitch_count,
    input logic                                regs_seq_start,
    input logic                                regs_seq_release,
    input logic                                log_seq_b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the limits and the log enable are followed here
    input drain_cfg_t                          regs_seq_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input drain_state_e                        seq_regs_state,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the power-fail cause is followed here
    input drain_cause_t                        seq_regs_cause,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                seq_regs_clean,
    input logic         [    DRAIN_EVENTS-1:0] seq_regs_event
);

  // the raw reset also covers the first cycles of a simulation that starts in reset without an edge on it
  logic reset;
  logic idle;
  logic trigger;

  assign reset   = !rst_n || !rst_sync_n;

  assign idle    = (seq_regs_state == DRAIN_IDLE);
  assign trigger = idle && (trigger_pf_request || regs_seq_start);

  // writes refused in their completing cycle
  logic write_refused;
  logic config_refused;
  logic release_refused;

  assign write_refused = apb_psel && apb_penable && apb_pwrite && apb_pready && apb_pslverr;
  assign config_refused  = write_refused && (apb_paddr inside {DREG_CTRL, DREG_FILTER, DREG_LIMIT, DREG_LOG_LIMIT,
                                                                DREG_LOG_ADDR_LO, DREG_LOG_ADDR_HI, DREG_LOG_ID});
  assign release_refused = write_refused && (apb_paddr == DREG_CMD) && apb_pwdata[CMD_RELEASE];

  // log bursts followed from the ports. A burst is open until its aw and last w are taken, and its id owes a b
  // from the offer to the first b of that id once the burst is no longer open.
  logic                      aw_open_q;
  logic                      w_open_q;
  logic [DRAIN_AXI_ID_W-1:0] burst_id_q;
  logic [ DRAIN_AXI_IDS-1:0] owed_q;
  logic [ DRAIN_AXI_IDS-1:0] owed_d;
  logic                      offer;
  logic                      b_first;

  assign offer   = log_awvalid && !aw_open_q;
  assign b_first = log_bvalid && owed_q[log_bid] && !((aw_open_q || w_open_q) && (burst_id_q == log_bid));

  always_comb begin
    owed_d = owed_q;
    if (b_first) begin
      owed_d[log_bid] = 1'b0;
    end
    if (offer) begin
      owed_d[log_awid] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      aw_open_q  <= 1'b0;
      w_open_q   <= 1'b0;
      burst_id_q <= '0;
      owed_q     <= '0;
    end else begin
      aw_open_q <= log_awvalid && !log_awready;
      if (offer) begin
        w_open_q   <= 1'b1;
        burst_id_q <= log_awid;
      end else if (log_wvalid && log_wready && log_wlast) begin
        w_open_q <= 1'b0;
      end
      owed_q <= owed_d;
    end
  end

  // what each drain has seen so far, followed from the ports
  logic [ DRAIN_COUNT_W-1:0] drains_q;
  logic [ DRAIN_LIMIT_W-1:0] drain_limit_q;
  logic [ DRAIN_LIMIT_W-1:0] log_limit_q;
  logic                      log_enable_q;
  logic [  DRAIN_TIME_W-1:0] quiesce_cycles_q;
  logic [  DRAIN_TIME_W-1:0] log_cycles_q;
  logic                      acked_q;
  logic                      offered_q;
  logic                      b_seen_q;
  logic [DRAIN_AXI_ID_W-1:0] drain_id;
  logic                      own_b;

  assign drain_id = drains_q[DRAIN_AXI_ID_W-1:0];
  assign own_b    = b_first && offered_q && (log_bid == drain_id);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      drains_q         <= '0;
      drain_limit_q    <= '0;
      log_limit_q      <= '0;
      log_enable_q     <= 1'b0;
      quiesce_cycles_q <= '0;
      log_cycles_q     <= '0;
      acked_q          <= 1'b0;
      offered_q        <= 1'b0;
      b_seen_q         <= 1'b0;
    end else if (trigger) begin
      drains_q         <= drains_q + 1'b1;
      drain_limit_q    <= regs_seq_cfg.drain_limit;
      log_limit_q      <= regs_seq_cfg.log_limit;
      log_enable_q     <= regs_seq_cfg.log_enable;
      quiesce_cycles_q <= '0;
      log_cycles_q     <= '0;
      acked_q          <= 1'b0;
      offered_q        <= 1'b0;
      b_seen_q         <= 1'b0;
    end else begin
      if (seq_regs_state == DRAIN_QUIESCE) begin
        quiesce_cycles_q <= quiesce_cycles_q + 1'b1;
        acked_q          <= acked_q || bridge_drain_quiesce_ack;
      end
      if (seq_regs_state == DRAIN_LOG) begin
        log_cycles_q <= log_cycles_q + 1'b1;
        offered_q    <= offered_q || offer;
        b_seen_q     <= b_seen_q || own_b;
      end
    end
  end

  // outputs in reset
  assert property (@(posedge clk)
      reset [* 2] |-> !drain_bridge_quiesce_req && !log_awvalid && !log_wvalid && !log_bready
                      && !apb_pready && !drain_done && !drain_ok && !drain_irq);

  // log responses are taken in every cycle out of reset but the first, whose ready is still low
  assert property (@(posedge clk) disable iff (reset) $past(rst_sync_n) |-> log_bready);
  assert property (@(posedge clk) disable iff (reset) !$past(rst_sync_n) |-> !log_bready);

  // log address and data held until taken
  assert property (@(posedge clk) disable iff (reset) log_awvalid && !log_awready |=> log_awvalid && $stable(
      log_awid
  ) && $stable(
      log_awaddr
  ));
  assert property (@(posedge clk) disable iff (reset) log_wvalid && !log_wready |=> log_wvalid && $stable(
      log_wdata
  ) && $stable(
      log_wlast
  ));

  // a burst is offered in log, address and first beat together, once the channels hold nothing of an earlier
  // burst and no earlier burst of its id owes a b
  assert property (@(posedge clk) disable iff (reset)
      offer |-> (seq_regs_state == DRAIN_LOG) && !w_open_q && log_wvalid && !log_wlast);
  assert property (@(posedge clk) disable iff (reset) log_wvalid |-> w_open_q || offer);
  assert property (@(posedge clk) disable iff (reset) offer |-> !owed_q[log_awid]);
  assert property (@(posedge clk) disable iff (reset) offer |-> (log_awid == drain_id) && !offered_q);

  // the log ends only on the first b of its own burst after the burst was taken
  assert property (@(posedge clk) disable iff (reset) (seq_regs_state == DRAIN_LOG) && log_seq_b_valid |-> own_b);

  // request from the trigger to an accepted release
  assert property (@(posedge clk) disable iff (reset)
      seq_regs_state inside {DRAIN_QUIESCE, DRAIN_GATHER, DRAIN_LOG, DRAIN_DONE} |-> drain_bridge_quiesce_req);
  assert property (@(posedge clk) disable iff (reset) idle |-> !drain_bridge_quiesce_req);
  assert property (@(posedge clk) disable iff (reset)
      drain_bridge_quiesce_req && !regs_seq_release |=> drain_bridge_quiesce_req);
  assert property (@(posedge clk) disable iff (reset) regs_seq_release |=> !drain_bridge_quiesce_req);
  assert property (@(posedge clk) disable iff (reset)
      regs_seq_release |-> (seq_regs_state == DRAIN_DONE) && !trigger_pf_request);

  // a passed warning with the enable set starts a drain at once
  assert property (@(posedge clk) disable iff (reset)
      idle && trigger_pf_request |=> (seq_regs_state == DRAIN_QUIESCE) && drain_bridge_quiesce_req);
  assert property (@(posedge clk) disable iff (reset) regs_seq_start |-> idle);

  // gather has a fixed length
  assert property (@(posedge clk) disable iff (reset) $rose(
      seq_regs_state == DRAIN_GATHER
  ) |-> (seq_regs_state == DRAIN_GATHER) [* DRAIN_GATHER_CYCLES] ##1 (seq_regs_state != DRAIN_GATHER));

  // done only once the quiesce and the log have ended
  assert property (@(posedge clk) disable iff (reset) $rose(
      drain_done
  ) |-> (acked_q || (quiesce_cycles_q > DRAIN_TIME_W'(drain_limit_q))) &&
      (!log_enable_q || b_seen_q || (log_cycles_q > DRAIN_TIME_W'(log_limit_q))));
  assert property (@(posedge clk) disable iff (reset) drain_done == (seq_regs_state == DRAIN_DONE));
  assert property (@(posedge clk) disable iff (reset) drain_ok |-> drain_done);

  assert property (@(posedge clk) disable iff (reset)
      seq_regs_state inside {DRAIN_IDLE, DRAIN_QUIESCE, DRAIN_GATHER, DRAIN_LOG, DRAIN_DONE, DRAIN_RELEASE});
  assert property (@(posedge clk) disable iff (reset) trigger_regs_glitch_count >= $past(trigger_regs_glitch_count));

  // states, causes and results
  drain_idle :
  cover property (@(posedge clk) disable iff (reset) seq_regs_state == DRAIN_IDLE);
  drain_quiesce :
  cover property (@(posedge clk) disable iff (reset) seq_regs_state == DRAIN_QUIESCE);
  drain_gather :
  cover property (@(posedge clk) disable iff (reset) seq_regs_state == DRAIN_GATHER);
  drain_log :
  cover property (@(posedge clk) disable iff (reset) seq_regs_state == DRAIN_LOG);
  drain_done_state :
  cover property (@(posedge clk) disable iff (reset) seq_regs_state == DRAIN_DONE);
  drain_release :
  cover property (@(posedge clk) disable iff (reset) seq_regs_state == DRAIN_RELEASE);
  cause_power_fail :
  cover property (@(posedge clk) disable iff (reset) trigger && trigger_pf_request && !regs_seq_start);
  cause_start :
  cover property (@(posedge clk) disable iff (reset) trigger && !trigger_pf_request && regs_seq_start);
  cause_both :
  cover property (@(posedge clk) disable iff (reset) trigger && trigger_pf_request && regs_seq_start);
  cause_power_fail_added :
  cover property (@(posedge clk) disable iff (reset)
      (seq_regs_state inside {DRAIN_QUIESCE, DRAIN_GATHER, DRAIN_LOG}) && trigger_pf_request
      && !seq_regs_cause.power_fail);
  status_done :
  cover property (@(posedge clk) disable iff (reset) seq_regs_event[EVENT_DONE]);
  quiesce_timeout :
  cover property (@(posedge clk) disable iff (reset) seq_regs_event[EVENT_TIMEOUT]);
  log_error :
  cover property (@(posedge clk) disable iff (reset) seq_regs_event[EVENT_LOG_ERR]);
  log_timeout :
  cover property (@(posedge clk) disable iff (reset) seq_regs_event[EVENT_LOG_TIMEOUT]);
  drain_ok_high :
  cover property (@(posedge clk) disable iff (reset) $rose(drain_ok));
  drain_clean :
  cover property (@(posedge clk) disable iff (reset) $rose(drain_done) && seq_regs_clean);
  drain_timed_out :
  cover property (@(posedge clk) disable iff (reset) $rose(drain_done) && !seq_regs_clean);
  log_disabled :
  cover property (@(posedge clk) disable iff (reset)
      (seq_regs_state == DRAIN_GATHER) ##1 (seq_regs_state == DRAIN_DONE));
  warning_glitch :
  cover property (@(posedge clk) disable iff (reset) trigger_regs_glitch);
  warning_ignored :
  cover property (@(posedge clk) disable iff (reset) trigger_regs_pf_ignored);
  log_behind_earlier_burst :
  cover property (@(posedge clk) disable iff (reset) (seq_regs_state == DRAIN_LOG) && $past(
      seq_regs_state == DRAIN_GATHER
  ) && !log_awvalid);
  log_behind_owed_b :
  cover property (@(posedge clk) disable iff (reset)
      (seq_regs_state == DRAIN_LOG) && !offered_q && owed_q[drain_id] && !aw_open_q && !w_open_q);
  log_offer_after_owed_b :
  cover property (@(posedge clk) disable iff (reset)
      (seq_regs_state == DRAIN_LOG) && !offered_q && b_first && (log_bid == drain_id) ##1 offer);
  log_b_dropped :
  cover property (@(posedge clk) disable iff (reset) log_bvalid && !((seq_regs_state == DRAIN_LOG) && own_b));

  // where requests meet
  release_refused_under_warning :
  cover property (@(posedge clk) disable iff (reset)
      (seq_regs_state == DRAIN_DONE) && trigger_pf_request && release_refused);
  warning_in_release :
  cover property (@(posedge clk) disable iff (reset) (seq_regs_state == DRAIN_RELEASE) && trigger_pf_request);
  config_refused_at_trigger :
  cover property (@(posedge clk) disable iff (reset) trigger && config_refused);
  ack_at_drain_limit :
  cover property (@(posedge clk) disable iff (reset)
      (seq_regs_state == DRAIN_QUIESCE) && bridge_drain_quiesce_ack
      && (quiesce_cycles_q == DRAIN_TIME_W'(drain_limit_q)));
  log_b_at_log_limit :
  cover property (@(posedge clk) disable iff (reset)
      (seq_regs_state == DRAIN_LOG) && own_b && (log_cycles_q == DRAIN_TIME_W'(log_limit_q)));

  // The reset is sampled one cycle late, because the state is already back in IDLE at the first edge in reset.
  reset_in_drain :
  cover property (@(posedge clk) !reset && !idle ##1 reset);

endmodule

bind gdv_drain gdv_drain_chk u_chk (.*);
