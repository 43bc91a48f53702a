module gdv_mirror_regs_chk
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   apb_psel,
    input logic                                   apb_penable,
    input logic                                   apb_pwrite,
    input logic           [MIRROR_APB_ADDR_W-1:0] apb_paddr,
    input logic           [       APB_DATA_W-1:0] apb_pwdata,
    input logic           [     APB_DATA_W/8-1:0] apb_pstrb,
    input logic                                   apb_pready,
    input logic           [       APB_DATA_W-1:0] apb_prdata,
    input logic                                   apb_pslverr,
    input mirror_status_t                         join_regs_status,
    input mirror_event_t                          join_regs_event,
    input logic                                   haz_regs_held,
    input mirror_cmd_t                            regs_join_cmd,
    input logic           [ MIRROR_TIMEOUT_W-1:0] regs_join_timeout,
    input logic           [    MIRROR_BASE_W-1:0] regs_fork_base,
    input logic                                   mirror_irq,
    input logic           [    MIRROR_EVENTS-1:0] status_q,
    input logic           [    MIRROR_EVENTS-1:0] irq_enable_q,
    input logic           [ MIRROR_COUNTER_W-1:0] missed_q,
    input logic           [ MIRROR_COUNTER_W-1:0] held_q
);

  localparam int unsigned STATE_COUNT_W = 10;

  // $past reaches back into reset only in the first cycle after it
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // completed accesses
  logic complete;
  logic write_done;
  logic read_done;

  assign complete   = apb_psel && apb_penable && apb_pready;
  assign write_done = complete && apb_pwrite;
  assign read_done  = complete && !apb_pwrite;

  // conditions the rules name
  logic state_off;
  logic state_sync;
  logic state_broken;
  logic entry_ready;
  logic config_ready;
  logic bad_address;
  logic full_strobe;
  logic enable_bit;
  logic resume_bit;

  assign state_off    = (join_regs_status.state == MIRROR_OFF);
  assign state_sync   = (join_regs_status.state == MIRROR_SYNC);
  assign state_broken = (join_regs_status.state == MIRROR_BROKEN);
  assign entry_ready  = join_regs_status.link_up && join_regs_status.idle;
  assign config_ready = state_off && join_regs_status.idle;
  assign bad_address  = (apb_paddr[1:0] != 2'b00) || (apb_paddr > MREG_HELD);
  assign full_strobe  = (apb_pstrb == '1);
  assign enable_bit   = apb_pwdata[MCTRL_EN];
  assign resume_bit   = apb_pwdata[MCMD_RESUME];

  // every reason a write is refused
  logic refuse_address;
  logic refuse_strobe;
  logic refuse_config;
  logic refuse_enable;
  logic refuse_resume;
  logic expect_error;
  logic accepted;

  assign refuse_address = write_done && bad_address;
  assign refuse_strobe = write_done && !full_strobe;
  assign refuse_config = write_done && (apb_paddr inside {MREG_BASE, MREG_TIMEOUT}) && !config_ready;
  assign refuse_enable = write_done && (apb_paddr == MREG_CTRL) && enable_bit && state_off && !entry_ready;
  assign refuse_resume = write_done && (apb_paddr == MREG_CMD) && resume_bit && !(state_broken && entry_ready);
  assign expect_error = refuse_address || refuse_strobe || refuse_config || refuse_enable || refuse_resume;
  assign accepted = write_done && !apb_pslverr;

  // events as status bits
  logic [MIRROR_EVENTS-1:0] events;
  logic [MIRROR_EVENTS-1:0] cleared;

  always_comb begin
    events                       = '0;
    events[MEVENT_LINK_ERR]      = join_regs_event.cause.link_err;
    events[MEVENT_TIMEOUT]       = join_regs_event.cause.timeout;
    events[MEVENT_LINK_DOWN]     = join_regs_event.cause.link_down;
    events[MEVENT_STALE_TIMEOUT] = join_regs_event.stale_timeout;
    events[MEVENT_MISSED]        = join_regs_event.missed;
  end

  assign cleared = (accepted && (apb_paddr == MREG_STATUS)) ? apb_pwdata[MIRROR_EVENTS-1:0] : '0;

  // register contents as a read in this cycle takes them
  logic [APB_DATA_W-1:0] expect_read;

  always_comb begin
    expect_read = '0;
    if (!bad_address) begin
      case (apb_paddr)
        MREG_ID:      expect_read = MIRROR_BLOCK_ID;
        MREG_CTRL:    expect_read[MCTRL_EN] = !state_off;
        MREG_STATUS:  expect_read = APB_DATA_W'(status_q);
        MREG_IRQ_EN:  expect_read = APB_DATA_W'(irq_enable_q);
        MREG_STATE: begin
          expect_read[1:0]   = join_regs_status.state;
          expect_read[2]     = join_regs_status.link_up;
          expect_read[13:4]  = STATE_COUNT_W'(join_regs_status.outstanding);
          expect_read[25:16] = STATE_COUNT_W'(join_regs_status.owed);
        end
        MREG_BASE:    expect_read = APB_DATA_W'(regs_fork_base);
        MREG_TIMEOUT: expect_read = APB_DATA_W'(regs_join_timeout);
        MREG_MISSED:  expect_read = missed_q;
        MREG_HELD:    expect_read = held_q;
        default:      expect_read = '0;
      endcase
    end
  end

  // outputs in reset
  assert property (@(posedge clk) !rst_n [* 2] |-> !apb_pready && (regs_join_cmd == '0) && !mirror_irq
                                              && (regs_join_timeout == MIRROR_TIMEOUT_RESET)
                                              && (regs_fork_base == '0));

  // responses
  assert property (@(posedge clk) disable iff (!rst_n) write_done |-> apb_pslverr == expect_error);
  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> apb_pslverr == bad_address);
  assert property (@(posedge clk) disable iff (!rst_n || !started_q) read_done |-> apb_prdata == $past(expect_read));

  // a command only from an accepted write, in its completing cycle
  assert property (@(posedge clk) disable iff (!rst_n) (regs_join_cmd != '0) |-> accepted && full_strobe);
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_join_cmd.enter_sync && regs_join_cmd.enter_off));
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_join_cmd.enter_sync |-> entry_ready
                                   && (((apb_paddr == MREG_CTRL) && enable_bit && state_off)
                                       || ((apb_paddr == MREG_CMD) && resume_bit && state_broken)));
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && (apb_paddr == MREG_CTRL) && enable_bit && state_off |-> regs_join_cmd.enter_sync);
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && (apb_paddr == MREG_CMD) && resume_bit |-> regs_join_cmd.enter_sync);
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_join_cmd.enter_off == (accepted && (apb_paddr == MREG_CTRL) && !enable_bit));

  // a refused write changes nothing
  assert property (@(posedge clk) disable iff (!rst_n) write_done && apb_pslverr |-> (regs_join_cmd == '0) ##1 ($stable(
      regs_join_timeout
  ) && $stable(
      regs_fork_base
  ) && $stable(
      irq_enable_q
  )));
  assert property (@(posedge clk) disable iff (!rst_n) write_done && apb_pslverr |=> status_q == $past(
      status_q | events
  ));

  // configuration and enables change only by an accepted write to them
  assert property (@(posedge clk) disable iff (!rst_n || !started_q) $changed(
      regs_fork_base
  ) |-> $past(
      accepted && (apb_paddr == MREG_BASE)
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !started_q) $changed(
      regs_join_timeout
  ) |-> $past(
      accepted && (apb_paddr == MREG_TIMEOUT)
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !started_q) $changed(
      irq_enable_q
  ) |-> $past(
      accepted && (apb_paddr == MREG_IRQ_EN)
  ));
  assert property (@(posedge clk) disable iff (!rst_n) accepted && (apb_paddr == MREG_BASE) |=> regs_fork_base == $past(
      apb_pwdata[MIRROR_BASE_W-1:0]
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && (apb_paddr == MREG_TIMEOUT) |=> regs_join_timeout == $past(
      apb_pwdata[MIRROR_TIMEOUT_W-1:0]
  ));
  assert property (@(posedge clk) disable iff (!rst_n) accepted && (apb_paddr == MREG_IRQ_EN) |=> irq_enable_q == $past(
      apb_pwdata[MIRROR_EVENTS-1:0]
  ));

  // status bits are set by their events, which win over a clear in the same cycle
  for (genvar i = 0; i < MIRROR_EVENTS; i++) begin : g_status
    assert property (@(posedge clk) disable iff (!rst_n) events[i] |=> status_q[i]);
    assert property (@(posedge clk) disable iff (!rst_n || !started_q) $rose(status_q[i]) |-> $past(events[i]));
    assert property (@(posedge clk) disable iff (!rst_n || !started_q) $fell(
        status_q[i]
    ) |-> $past(
        cleared[i] && !events[i]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) status_q[i] && !cleared[i] |=> status_q[i]);
  end

  // the interrupt follows the enabled status one cycle later
  assert property (@(posedge clk) disable iff (!rst_n || !started_q) mirror_irq == $past(
      (status_q & irq_enable_q) != '0
  ));

  // counters saturate and never decrease
  assert property (@(posedge clk) disable iff (!rst_n || !started_q) missed_q >= $past(missed_q));
  assert property (@(posedge clk) disable iff (!rst_n || !started_q) held_q >= $past(held_q));
  assert property (@(posedge clk) disable iff (!rst_n) join_regs_event.missed && (missed_q != '1) |=> missed_q == $past(
      missed_q
  ) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n) !join_regs_event.missed || (missed_q == '1) |=> $stable(
      missed_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n) haz_regs_held && (held_q != '1) |=> held_q == $past(
      held_q
  ) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n) !haz_regs_held || (held_q == '1) |=> $stable(held_q));

  // refused writes
  refused_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_address && (apb_paddr[1:0] != 2'b00));
  refused_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_address && (apb_paddr[1:0] == 2'b00));
  refused_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_strobe && !bad_address);
  refused_config_state :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_config && full_strobe && !state_off);
  refused_config_busy :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_config && full_strobe && state_off);
  refused_enable_link_down :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_enable && full_strobe && !join_regs_status.link_up);
  refused_enable_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      refuse_enable && full_strobe && join_regs_status.link_up && !join_regs_status.idle);
  refused_resume_state :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_resume && full_strobe && !state_broken);
  refused_resume_in_break_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      refuse_resume && full_strobe && state_sync && (join_regs_event.cause != '0));
  refused_resume_link_down :
  cover property (@(posedge clk) disable iff (!rst_n)
      refuse_resume && full_strobe && state_broken && !join_regs_status.link_up);
  refused_resume_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      refuse_resume && full_strobe && state_broken && join_regs_status.link_up && !join_regs_status.idle);
  refused_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_done && bad_address);

  // accepted commands and writes without effect
  enable_to_sync :
  cover property (@(posedge clk) disable iff (!rst_n) regs_join_cmd.enter_sync && state_off);
  resume_to_sync :
  cover property (@(posedge clk) disable iff (!rst_n) regs_join_cmd.enter_sync && state_broken);
  disable_in_off :
  cover property (@(posedge clk) disable iff (!rst_n) regs_join_cmd.enter_off && state_off);
  disable_in_sync :
  cover property (@(posedge clk) disable iff (!rst_n) regs_join_cmd.enter_off && state_sync);
  disable_in_broken :
  cover property (@(posedge clk) disable iff (!rst_n) regs_join_cmd.enter_off && state_broken);
  disable_in_break_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_join_cmd.enter_off && state_sync && (join_regs_event.cause != '0));
  enable_while_on :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && (apb_paddr == MREG_CTRL) && enable_bit && !state_off);
  resume_zero :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && (apb_paddr == MREG_CMD) && !resume_bit);
  base_written :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && (apb_paddr == MREG_BASE));
  timeout_written :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && (apb_paddr == MREG_TIMEOUT));
  read_only_written :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && (apb_paddr inside {MREG_ID, MREG_STATE, MREG_MISSED, MREG_HELD}));

  // where requests meet
  event_beats_clear :
  cover property (@(posedge clk) disable iff (!rst_n) (cleared & events) != '0);
  irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(mirror_irq));
  irq_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(mirror_irq));

endmodule

bind gdv_mirror_regs gdv_mirror_regs_chk u_chk (.*);
