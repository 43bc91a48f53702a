`include "gdv_prop_defs.svh"

module gdv_drain_prop
  import gdv_pkg::*;
  import gdv_drain_pkg::*;
#(
    parameter int unsigned LIMIT_MAX = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                apb_psel,
    input logic                                apb_penable,
    input logic                                apb_pwrite,
    input logic         [DRAIN_APB_ADDR_W-1:0] apb_paddr,
    input logic         [      APB_DATA_W-1:0] apb_pwdata,
    input logic         [    APB_DATA_W/8-1:0] apb_pstrb,
    input logic                                apb_pready,
    input logic                                apb_pslverr,
    input logic                                drain_bridge_quiesce_req,
    input logic                                bridge_drain_quiesce_ack,
    input logic                                log_awvalid,
    input logic                                log_awready,
    input logic         [  DRAIN_AXI_ID_W-1:0] log_awid,
    input logic                                log_wvalid,
    input logic                                log_wready,
    input logic                                log_wlast,
    input logic                                log_bvalid,
    input logic         [  DRAIN_AXI_ID_W-1:0] log_bid,
    input logic                                drain_done,
    input drain_state_e                        seq_regs_state,
    input logic                                trigger_regs_warn_filtered,
    input logic                                regs_trigger_pf_enable,
    input drain_cfg_t                          regs_seq_cfg
);

  localparam int unsigned COUNT_W = $clog2(LIMIT_MAX + 2);
  localparam int unsigned ORDER_W = 3;
  localparam int unsigned RING = 4;

  // apb transfers
  logic                        psel_q;
  logic                        penable_q;
  logic                        pready_q;
  logic [DRAIN_APB_ADDR_W-1:0] paddr_q;
  logic                        pwrite_q;
  logic [      APB_DATA_W-1:0] pwdata_q;
  logic [    APB_DATA_W/8-1:0] pstrb_q;
  logic                        setup_q;
  logic                        waiting_q;
  logic                        write_done;
  logic                        write_ok;
  logic                        limit_write;
  logic                        drain_limit_set_q;
  logic                        log_limit_set_q;

  assign setup_q = psel_q && !penable_q;
  assign waiting_q = psel_q && penable_q && !pready_q;
  assign write_done = apb_psel && apb_penable && apb_pready && apb_pwrite;
  assign write_ok = write_done && !apb_pslverr;
  assign limit_write = apb_paddr inside {DREG_FILTER, DREG_LIMIT, DREG_LOG_LIMIT};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel_q            <= 1'b0;
      penable_q         <= 1'b0;
      pready_q          <= 1'b0;
      paddr_q           <= '0;
      pwrite_q          <= 1'b0;
      pwdata_q          <= '0;
      pstrb_q           <= '0;
      drain_limit_set_q <= 1'b0;
      log_limit_set_q   <= 1'b0;
    end else begin
      psel_q    <= apb_psel;
      penable_q <= apb_penable;
      pready_q  <= apb_pready;
      paddr_q   <= apb_paddr;
      pwrite_q  <= apb_pwrite;
      pwdata_q  <= apb_pwdata;
      pstrb_q   <= apb_pstrb;
      if (write_ok && (apb_paddr == DREG_LIMIT)) begin
        drain_limit_set_q <= 1'b1;
      end
      if (write_ok && (apb_paddr == DREG_LOG_LIMIT)) begin
        log_limit_set_q <= 1'b1;
      end
    end
  end

  `GDV_ASSUME(apb_enable_in_select, !apb_penable || apb_psel)
  `GDV_ASSUME(apb_access_after_setup, !apb_penable || setup_q || waiting_q)
  `GDV_ASSUME(apb_setup_to_access, !setup_q || (apb_psel && apb_penable))
  `GDV_ASSUME(apb_wait_holds, !waiting_q || (apb_psel && apb_penable))
  `GDV_ASSUME(apb_fields_stable,
              !(setup_q || waiting_q) || ((apb_paddr == paddr_q) && (apb_pwrite == pwrite_q)
              && (apb_pwdata == pwdata_q) && (apb_pstrb == pstrb_q)))

  // small limits, and firmware sets both limits before it enables or starts a drain
  `GDV_ASSUME(small_limits, !(apb_psel && apb_pwrite && limit_write) || (apb_pwdata <= APB_DATA_W'(LIMIT_MAX)))
  `GDV_ASSUME(limits_first,
              !(apb_psel && apb_pwrite && (apb_paddr inside {DREG_CTRL, DREG_CMD}))
              || (drain_limit_set_q && log_limit_set_q))

  // quiesce acknowledge, as the bridge gives it
  logic request_q;
  logic request_qq;
  logic ack_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q  <= 1'b0;
      request_qq <= 1'b0;
      ack_q      <= 1'b0;
    end else begin
      request_q  <= drain_bridge_quiesce_req;
      request_qq <= request_q;
      ack_q      <= bridge_drain_quiesce_ack;
    end
  end

  `GDV_ASSUME(ack_low, request_q || !bridge_drain_quiesce_ack)
  `GDV_ASSUME(ack_rise, !bridge_drain_quiesce_ack || ack_q || (request_q && request_qq))
  // the acknowledge can still rise in the cycle in which the request falls, because the bridge decides it from the
  // request of the cycle before.
  `GDV_ASSUME(ack_fall_late, drain_bridge_quiesce_req || !request_q || !ack_q || bridge_drain_quiesce_ack)

  // log port, bursts in the order their aw was taken
  logic                                   aw_take;
  logic                                   w_last_take;
  logic [ ORDER_W-1:0]                    aw_count_q;
  logic [ ORDER_W-1:0]                    w_last_count_q;
  logic [ ORDER_W-1:0]                    w_ahead;
  logic [ ORDER_W-1:0]                    aw_ahead;
  logic [    RING-1:0][DRAIN_AXI_ID_W-1:0] aw_ids_q;
  logic [DRAIN_AXI_IDS-1:0]               b_due_q;
  logic [DRAIN_AXI_IDS-1:0]               b_due_d;
  logic [DRAIN_AXI_IDS-1:0]               complete;

  assign aw_take     = log_awvalid && log_awready;
  assign w_last_take = log_wvalid && log_wready && log_wlast;
  assign w_ahead     = w_last_count_q - aw_count_q;
  assign aw_ahead    = aw_count_q - w_last_count_q;

  always_comb begin
    complete = '0;
    if (aw_take && ((w_ahead != '0 && !w_ahead[ORDER_W-1]) || (w_last_take && (w_ahead == '0)))) begin
      complete[log_awid] = 1'b1;
    end
    if (w_last_take && (aw_ahead != '0) && !aw_ahead[ORDER_W-1]) begin
      complete[aw_ids_q[w_last_count_q[$clog2(RING)-1:0]]] = 1'b1;
    end
    b_due_d = b_due_q;
    if (log_bvalid) begin
      b_due_d[log_bid] = 1'b0;
    end
    b_due_d = b_due_d | complete;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q     <= '0;
      w_last_count_q <= '0;
      aw_ids_q       <= '0;
      b_due_q        <= '0;
    end else begin
      if (aw_take) begin
        aw_ids_q[aw_count_q[$clog2(RING)-1:0]] <= log_awid;
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (w_last_take) begin
        w_last_count_q <= w_last_count_q + 1'b1;
      end
      b_due_q <= b_due_d;
    end
  end

  `GDV_ASSUME(log_b_after_burst, !log_bvalid || b_due_q[log_bid])

  // trigger and release as the registers accept them
  logic in_idle;
  logic warn_enabled;
  logic start;
  logic release_accepted;
  logic trigger;

  assign in_idle = (seq_regs_state == DRAIN_IDLE);
  assign warn_enabled = trigger_regs_warn_filtered && regs_trigger_pf_enable;
  assign start = write_done && (apb_paddr == DREG_CMD) && (apb_pstrb == '1)
              && (apb_pwdata[CMD_RELEASE:CMD_START] == 2'b01);
  assign release_accepted = write_done && (apb_paddr == DREG_CMD) && (apb_pstrb == '1)
                         && (apb_pwdata[CMD_RELEASE:CMD_START] == 2'b10)
                         && (seq_regs_state == DRAIN_DONE) && !warn_enabled;
  assign trigger = in_idle && (warn_enabled || start);

  // drain shadow
  logic                      request_expect_q;
  logic                      warn_start_q;
  logic [DRAIN_AXI_ID_W-1:0] drain_id_q;
  logic [DRAIN_AXI_ID_W-1:0] drain_id_next;
  logic [       COUNT_W-1:0] drain_limit_q;
  logic [       COUNT_W-1:0] log_limit_q;
  logic [       COUNT_W-1:0] quiesce_cycles_q;
  logic [       COUNT_W-1:0] log_cycles_q;
  logic                      burst_complete_q;
  logic                      quiesce_over_q;
  logic                      log_over_q;
  logic                      done_q;
  logic                      log_b;

  assign drain_id_next = drain_id_q + 1'b1;
  assign log_b = log_bvalid && (log_bid == drain_id_q) && burst_complete_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_expect_q <= 1'b0;
      warn_start_q     <= 1'b0;
      drain_id_q       <= '0;
      drain_limit_q    <= '0;
      log_limit_q      <= '0;
      quiesce_cycles_q <= '0;
      log_cycles_q     <= '0;
      burst_complete_q <= 1'b0;
      quiesce_over_q   <= 1'b0;
      log_over_q       <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      warn_start_q <= in_idle && warn_enabled;
      done_q       <= drain_done;
      if (trigger || release_accepted) begin
        request_expect_q <= trigger;
      end

      if (trigger) begin
        drain_id_q       <= drain_id_next;
        drain_limit_q    <= COUNT_W'(regs_seq_cfg.drain_limit);
        log_limit_q      <= COUNT_W'(regs_seq_cfg.log_limit);
        quiesce_cycles_q <= '0;
        log_cycles_q     <= '0;
        burst_complete_q <= 1'b0;
        quiesce_over_q   <= 1'b0;
        log_over_q       <= !regs_seq_cfg.log_enable;
      end else begin
        if (complete[drain_id_q]) begin
          burst_complete_q <= 1'b1;
        end
        if (seq_regs_state == DRAIN_QUIESCE) begin
          if (quiesce_cycles_q != '1) begin
            quiesce_cycles_q <= quiesce_cycles_q + 1'b1;
          end
          if (bridge_drain_quiesce_ack || (quiesce_cycles_q >= drain_limit_q)) begin
            quiesce_over_q <= 1'b1;
          end
        end
        if (seq_regs_state == DRAIN_LOG) begin
          if (log_cycles_q != '1) begin
            log_cycles_q <= log_cycles_q + 1'b1;
          end
          if (log_b || (log_cycles_q >= log_limit_q)) begin
            log_over_q <= 1'b1;
          end
        end
      end
    end
  end

  `GDV_PROVE(done_after_quiesce, !drain_done || done_q || quiesce_over_q)
  `GDV_PROVE(done_after_log, !drain_done || done_q || log_over_q)
  `GDV_PROVE(request_held, drain_bridge_quiesce_req == request_expect_q)
  `GDV_PROVE(warning_starts_drain, !warn_start_q || drain_bridge_quiesce_req)

endmodule

bind gdv_drain gdv_drain_prop u_prop (
    .*,
    .rst_n(rst_sync_n)
);
