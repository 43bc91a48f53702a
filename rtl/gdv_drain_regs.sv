module gdv_drain_regs
  import gdv_pkg::*;
  import gdv_drain_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                apb_psel,
    input  logic                                apb_penable,
    input  logic                                apb_pwrite,
    input  logic         [DRAIN_APB_ADDR_W-1:0] apb_paddr,
    input  logic         [      APB_DATA_W-1:0] apb_pwdata,
    input  logic         [    APB_DATA_W/8-1:0] apb_pstrb,
    output logic                                apb_pready,
    output logic         [      APB_DATA_W-1:0] apb_prdata,
    output logic                                apb_pslverr,
    input  drain_state_e                        seq_regs_state,
    input  drain_cause_t                        seq_regs_cause,
    input  logic                                seq_regs_clean,
    input  logic         [   DRAIN_COUNT_W-1:0] seq_regs_count,
    input  logic         [    DRAIN_TIME_W-1:0] seq_regs_ack_time,
    input  logic         [    DRAIN_TIME_W-1:0] seq_regs_done_time,
    input  logic         [    DRAIN_EVENTS-1:0] seq_regs_event,
    input  logic                                drain_bridge_quiesce_req,
    input  logic                                bridge_drain_quiesce_ack,
    input  logic                                drain_done,
    input  logic                                drain_ok,
    input  logic                                trigger_pf_request,
    input  logic                                trigger_regs_warn_sync,
    input  logic                                trigger_regs_warn_filtered,
    input  logic                                trigger_regs_glitch,
    input  logic                                trigger_regs_pf_ignored,
    input  logic         [  DRAIN_GLITCH_W-1:0] trigger_regs_glitch_count,
    output logic         [  DRAIN_FILTER_W-1:0] regs_trigger_filter,
    output logic                                regs_trigger_pf_enable,
    output drain_cfg_t                          regs_seq_cfg,
    output logic                                regs_seq_start,
    output logic                                regs_seq_release,
    output logic                                drain_irq
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned ADDR_HI_LSB = APB_DATA_W;
  localparam int unsigned ADDR_HI_W = MEM_ADDR_W - ADDR_HI_LSB;

  // register state
  logic                                    pf_enable_q;
  logic                                    log_enable_q;
  logic [              DRAIN_FILTER_W-1:0] filter_q;
  logic [               DRAIN_LIMIT_W-1:0] drain_limit_q;
  logic [               DRAIN_LIMIT_W-1:0] log_limit_q;
  logic [MEM_ADDR_W-1:DRAIN_LOG_ALIGN_LSB] log_addr_q;
  logic [              DRAIN_LOG_ID_W-1:0] log_id_q;
  logic [                DRAIN_EVENTS-1:0] status_q;
  logic [                DRAIN_EVENTS-1:0] irq_enable_q;
  logic                                    irq_q;

  // decode held from the setup phase
  logic [            DRAIN_APB_ADDR_W-1:0] addr_q;
  logic                                    addr_error_q;
  logic                                    addr_error;

  assign addr_error = (apb_paddr[WORD_LSB-1:0] != '0) || (apb_paddr > DREG_GLITCH_COUNT);

  // access phase
  logic                  apb_capture;
  logic                  apb_write;
  logic                  access_error;
  logic [APB_DATA_W-1:0] read_data;

  gdv_apb_access #(
      .ADDR_W(DRAIN_APB_ADDR_W)
  ) u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pready    (apb_pready),
      .apb_prdata    (apb_prdata),
      .apb_pslverr   (apb_pslverr),
      .apb_regs_setup(apb_capture),
      .apb_regs_addr (addr_q),
      .apb_regs_write(apb_write),
      .regs_apb_rdata(read_data),
      .regs_apb_error(access_error)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_error_q <= 1'b0;
    end else if (apb_capture) begin
      addr_error_q <= addr_error;
    end
  end

  // configuration is locked outside idle and in the cycle of a warning trigger
  logic config_addr;
  logic config_locked;
  logic cmd_start;
  logic cmd_release;
  logic cmd_error;
  logic write_error;
  logic write_ok;

  assign config_addr = (addr_q inside {
      DREG_CTRL,
      DREG_FILTER,
      DREG_LIMIT,
      DREG_LOG_LIMIT,
      DREG_LOG_ADDR_LO,
      DREG_LOG_ADDR_HI,
      DREG_LOG_ID
  });
  assign config_locked = (seq_regs_state != DRAIN_IDLE) || trigger_pf_request;

  assign cmd_start = apb_pwdata[CMD_START];
  assign cmd_release = apb_pwdata[CMD_RELEASE];
  assign cmd_error = (cmd_start && cmd_release)
                  || (cmd_start && (seq_regs_state != DRAIN_IDLE))
                  || (cmd_release && ((seq_regs_state != DRAIN_DONE) || trigger_pf_request));

  assign write_error = addr_error_q
                    || (apb_pstrb != '1)
                    || (config_addr && config_locked)
                    || ((addr_q == DREG_CMD) && cmd_error);
  assign write_ok = apb_write && !write_error;
  assign access_error = apb_write ? write_error : addr_error_q;

  // write strobes
  logic write_config;
  logic write_status;
  logic write_irq_enable;

  assign write_config     = write_ok && config_addr;
  assign write_status     = write_ok && (addr_q == DREG_STATUS);
  assign write_irq_enable = write_ok && (addr_q == DREG_IRQ_EN);

  // the commands are decoded beside the error to keep them short, because the trigger loads most of the sequence
  logic cmd_write;

  assign cmd_write = apb_write && (addr_q == DREG_CMD) && (apb_pstrb == '1);
  assign regs_seq_start = cmd_write && cmd_start && !cmd_release && (seq_regs_state == DRAIN_IDLE);
  assign regs_seq_release = cmd_write && cmd_release && !cmd_start && (seq_regs_state == DRAIN_DONE)
                         && !trigger_pf_request;

  // configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_enable_q   <= 1'b0;
      log_enable_q  <= 1'b0;
      filter_q      <= DRAIN_FILTER_RESET;
      drain_limit_q <= DRAIN_LIMIT_RESET;
      log_limit_q   <= DRAIN_LIMIT_RESET;
      log_addr_q    <= '0;
      log_id_q      <= '0;
    end else if (write_config) begin
      case (addr_q)
        DREG_CTRL: begin
          pf_enable_q  <= apb_pwdata[CTRL_PF_EN];
          log_enable_q <= apb_pwdata[CTRL_LOG_EN];
        end
        DREG_FILTER: filter_q <= apb_pwdata[DRAIN_FILTER_W-1:0];
        DREG_LIMIT: drain_limit_q <= apb_pwdata[DRAIN_LIMIT_W-1:0];
        DREG_LOG_LIMIT: log_limit_q <= apb_pwdata[DRAIN_LIMIT_W-1:0];
        DREG_LOG_ADDR_LO: log_addr_q[ADDR_HI_LSB-1:DRAIN_LOG_ALIGN_LSB] <= apb_pwdata[APB_DATA_W-1:DRAIN_LOG_ALIGN_LSB];
        DREG_LOG_ADDR_HI: log_addr_q[MEM_ADDR_W-1:ADDR_HI_LSB] <= apb_pwdata[ADDR_HI_W-1:0];
        DREG_LOG_ID: log_id_q <= apb_pwdata;
        default: ;
      endcase
    end
  end

  // status, an event in the cycle of a clearing write wins
  logic [DRAIN_EVENTS-1:0] event_set;
  logic [DRAIN_EVENTS-1:0] status_clear;

  always_comb begin
    event_set                   = seq_regs_event;
    event_set[EVENT_GLITCH]     = trigger_regs_glitch;
    event_set[EVENT_PF_IGNORED] = trigger_regs_pf_ignored;
  end

  assign status_clear = write_status ? apb_pwdata[DRAIN_EVENTS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | event_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_irq_enable) begin
      irq_enable_q <= apb_pwdata[DRAIN_EVENTS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= ((status_q & irq_enable_q) != '0);
    end
  end

  // read data, taken in the first access cycle
  drain_state_reg_t state_view;

  always_comb begin
    state_view                  = '0;
    state_view.state            = seq_regs_state;
    state_view.request          = drain_bridge_quiesce_req;
    state_view.ack              = bridge_drain_quiesce_ack;
    state_view.done             = drain_done;
    state_view.done_ok          = drain_ok;
    state_view.warn_filtered    = trigger_regs_warn_filtered;
    state_view.warn_sync        = trigger_regs_warn_sync;
    state_view.cause_power_fail = seq_regs_cause.power_fail;
    state_view.cause_start      = seq_regs_cause.start;
    state_view.clean            = seq_regs_clean;
  end

  always_comb begin
    read_data = '0;
    case (addr_q)
      DREG_ID: read_data = DRAIN_BLOCK_ID;
      DREG_CTRL: begin
        read_data[CTRL_PF_EN]  = pf_enable_q;
        read_data[CTRL_LOG_EN] = log_enable_q;
      end
      DREG_STATUS: read_data = APB_DATA_W'(status_q);
      DREG_IRQ_EN: read_data = APB_DATA_W'(irq_enable_q);
      DREG_STATE: read_data = state_view;
      DREG_FILTER: read_data = APB_DATA_W'(filter_q);
      DREG_LIMIT: read_data = APB_DATA_W'(drain_limit_q);
      DREG_LOG_LIMIT: read_data = APB_DATA_W'(log_limit_q);
      DREG_LOG_ADDR_LO: read_data = {log_addr_q[ADDR_HI_LSB-1:DRAIN_LOG_ALIGN_LSB], DRAIN_LOG_ALIGN_LSB'(0)};
      DREG_LOG_ADDR_HI: read_data = APB_DATA_W'(log_addr_q[MEM_ADDR_W-1:ADDR_HI_LSB]);
      DREG_LOG_ID: read_data = log_id_q;
      DREG_COUNT: read_data = APB_DATA_W'(seq_regs_count);
      DREG_ACK_TIME: read_data = seq_regs_ack_time;
      DREG_DONE_TIME: read_data = seq_regs_done_time;
      DREG_GLITCH_COUNT: read_data = APB_DATA_W'(trigger_regs_glitch_count);
      default: read_data = '0;
    endcase
  end

  assign regs_trigger_filter = filter_q;
  assign regs_trigger_pf_enable = pf_enable_q;
  assign regs_seq_cfg = '{
          log_enable: log_enable_q,
          drain_limit: drain_limit_q,
          log_limit: log_limit_q,
          log_addr: log_addr_q,
          log_id: log_id_q
      };
  assign drain_irq = irq_q;

endmodule
