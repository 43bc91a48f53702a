module gdv_mirror_regs
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   apb_psel,
    input  logic                                   apb_penable,
    input  logic                                   apb_pwrite,
    input  logic           [MIRROR_APB_ADDR_W-1:0] apb_paddr,
    input  logic           [       APB_DATA_W-1:0] apb_pwdata,
    input  logic           [     APB_DATA_W/8-1:0] apb_pstrb,
    output logic                                   apb_pready,
    output logic           [       APB_DATA_W-1:0] apb_prdata,
    output logic                                   apb_pslverr,
    input  mirror_status_t                         join_regs_status,
    input  mirror_event_t                          join_regs_event,
    input  logic                                   haz_regs_held,
    output mirror_cmd_t                            regs_join_cmd,
    output logic           [ MIRROR_TIMEOUT_W-1:0] regs_join_timeout,
    output logic           [    MIRROR_BASE_W-1:0] regs_fork_base,
    output logic                                   mirror_irq
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned STATE_COUNT_W = 10;

  // MIRROR_STATE as read
  typedef struct packed {
    logic [5:0]               reserved_26;
    logic [STATE_COUNT_W-1:0] owed;
    logic [1:0]               reserved_14;
    logic [STATE_COUNT_W-1:0] outstanding;
    logic                     reserved_3;
    logic                     link_up;
    mirror_state_e            state;
  } state_view_t;

  // register state
  logic [    MIRROR_BASE_W-1:0] base_q;
  logic [ MIRROR_TIMEOUT_W-1:0] timeout_q;
  logic [    MIRROR_EVENTS-1:0] status_q;
  logic [    MIRROR_EVENTS-1:0] irq_enable_q;
  logic [ MIRROR_COUNTER_W-1:0] missed_q;
  logic [ MIRROR_COUNTER_W-1:0] held_q;
  logic                         irq_q;

  // decode held from the setup phase
  logic [MIRROR_APB_ADDR_W-1:0] addr_q;
  logic                         addr_error_q;
  logic                         addr_error;

  assign addr_error = (apb_paddr[WORD_LSB-1:0] != '0) || (apb_paddr > MREG_HELD);

  // access phase
  logic                  apb_capture;
  logic                  apb_write;
  logic                  access_error;
  logic [APB_DATA_W-1:0] read_data;

  gdv_apb_access #(
      .ADDR_W(MIRROR_APB_ADDR_W)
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

  // entry conditions, all from flops of the completion side
  logic state_off;
  logic state_broken;
  logic sync_allowed;
  logic config_allowed;

  assign state_off      = (join_regs_status.state == MIRROR_OFF);
  assign state_broken   = (join_regs_status.state == MIRROR_BROKEN);
  assign sync_allowed   = join_regs_status.link_up && join_regs_status.idle;
  assign config_allowed = state_off && join_regs_status.idle;

  // write checks
  logic write_full;
  logic config_addr;
  logic write_enable;
  logic write_resume;
  logic enable_refused;
  logic resume_refused;
  logic write_error;
  logic write_ok;

  assign write_full = (apb_pstrb == '1);
  assign config_addr = (addr_q == MREG_BASE) || (addr_q == MREG_TIMEOUT);
  assign write_enable = (addr_q == MREG_CTRL) && apb_pwdata[MCTRL_EN];
  assign write_resume = (addr_q == MREG_CMD) && apb_pwdata[MCMD_RESUME];
  assign enable_refused = write_enable && state_off && !sync_allowed;
  assign resume_refused = write_resume && !(state_broken && sync_allowed);

  assign write_error = addr_error_q
                    || !write_full
                    || (config_addr && !config_allowed)
                    || enable_refused
                    || resume_refused;
  assign write_ok = apb_write && !write_error;
  assign access_error = apb_write ? write_error : addr_error_q;

  // commands in the access cycle of the write, so the state moves from the next cycle
  logic write_command;

  assign write_command = apb_write && write_full;

  always_comb begin
    regs_join_cmd = '0;
    regs_join_cmd.enter_off = write_command && (addr_q == MREG_CTRL) && !apb_pwdata[MCTRL_EN];
    regs_join_cmd.enter_sync = write_command && sync_allowed
                            && ((write_enable && state_off) || (write_resume && state_broken));
  end

  // configuration
  logic write_base;
  logic write_timeout;
  logic write_status;
  logic write_irq_enable;

  assign write_base       = write_ok && (addr_q == MREG_BASE);
  assign write_timeout    = write_ok && (addr_q == MREG_TIMEOUT);
  assign write_status     = write_ok && (addr_q == MREG_STATUS);
  assign write_irq_enable = write_ok && (addr_q == MREG_IRQ_EN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else if (write_base) begin
      base_q <= apb_pwdata[MIRROR_BASE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= MIRROR_TIMEOUT_RESET;
    end else if (write_timeout) begin
      timeout_q <= apb_pwdata[MIRROR_TIMEOUT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_irq_enable) begin
      irq_enable_q <= apb_pwdata[MIRROR_EVENTS-1:0];
    end
  end

  // status, an event in the cycle of a clearing write wins
  logic [MIRROR_EVENTS-1:0] event_set;
  logic [MIRROR_EVENTS-1:0] status_clear;

  always_comb begin
    event_set                       = '0;
    event_set[MEVENT_LINK_ERR]      = join_regs_event.cause.link_err;
    event_set[MEVENT_TIMEOUT]       = join_regs_event.cause.timeout;
    event_set[MEVENT_LINK_DOWN]     = join_regs_event.cause.link_down;
    event_set[MEVENT_STALE_TIMEOUT] = join_regs_event.stale_timeout;
    event_set[MEVENT_MISSED]        = join_regs_event.missed;
  end

  assign status_clear = write_status ? apb_pwdata[MIRROR_EVENTS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | event_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= ((status_q & irq_enable_q) != '0);
    end
  end

  // saturating counters
  logic missed_count;
  logic held_count;

  assign missed_count = join_regs_event.missed && (missed_q != '1);
  assign held_count   = haz_regs_held && (held_q != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed_q <= '0;
    end else if (missed_count) begin
      missed_q <= missed_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (held_count) begin
      held_q <= held_q + 1'b1;
    end
  end

  // read data, taken in the first access cycle
  state_view_t state_view;

  always_comb begin
    state_view             = '0;
    state_view.state       = join_regs_status.state;
    state_view.link_up     = join_regs_status.link_up;
    state_view.outstanding = STATE_COUNT_W'(join_regs_status.outstanding);
    state_view.owed        = STATE_COUNT_W'(join_regs_status.owed);
  end

  always_comb begin
    read_data = '0;
    case (addr_q)
      MREG_ID: read_data = MIRROR_BLOCK_ID;
      MREG_CTRL: read_data[MCTRL_EN] = !state_off;
      MREG_STATUS: read_data = APB_DATA_W'(status_q);
      MREG_IRQ_EN: read_data = APB_DATA_W'(irq_enable_q);
      MREG_STATE: read_data = state_view;
      MREG_BASE: read_data = APB_DATA_W'(base_q);
      MREG_TIMEOUT: read_data = APB_DATA_W'(timeout_q);
      MREG_MISSED: read_data = missed_q;
      MREG_HELD: read_data = held_q;
      default: read_data = '0;
    endcase
  end

  assign regs_join_timeout = timeout_q;
  assign regs_fork_base    = base_q;
  assign mirror_irq        = irq_q;

endmodule
