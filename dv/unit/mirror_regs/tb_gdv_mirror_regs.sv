module tb_gdv_mirror_regs;
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;

  localparam int unsigned STEPS = 6000;
  localparam int unsigned STATE_COUNT_W = 10;
  localparam logic [MIRROR_COUNTER_W-1:0] COUNT_NEAR_FULL = 32'hFFFF_FFF0;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   apb_psel = 1'b0;
  logic                                   apb_penable = 1'b0;
  logic                                   apb_pwrite = 1'b0;
  logic           [MIRROR_APB_ADDR_W-1:0] apb_paddr = '0;
  logic           [       APB_DATA_W-1:0] apb_pwdata = '0;
  logic           [     APB_DATA_W/8-1:0] apb_pstrb = '0;
  logic                                   apb_pready;
  logic           [       APB_DATA_W-1:0] apb_prdata;
  logic                                   apb_pslverr;
  mirror_status_t                         status;
  mirror_event_t                          events = '0;
  logic                                   held = 1'b0;
  mirror_cmd_t                            cmd;
  logic           [ MIRROR_TIMEOUT_W-1:0] timeout;
  logic           [    MIRROR_BASE_W-1:0] base;
  logic                                   mirror_irq;

  int unsigned                            seed = 1;
  int unsigned                            errors = 0;
  int unsigned                            refused = 0;
  int unsigned                            enables = 0;
  int unsigned                            resumes = 0;
  int unsigned                            disables = 0;
  int unsigned                            reads = 0;
  int unsigned                            choice = 0;
  logic           [ MIRROR_COUNTER_W-1:0] count_preload = '0;
  int unsigned                            saturated = 0;

  always #5 clk = !clk;

  gdv_mirror_regs u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .join_regs_status (status),
      .join_regs_event  (events),
      .haz_regs_held    (held),
      .regs_join_cmd    (cmd),
      .regs_join_timeout(timeout),
      .regs_fork_base   (base),
      .mirror_irq       (mirror_irq)
  );

  // completion side, which follows the commands and breaks SYNC at random
  logic break_now = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '{state: MIRROR_OFF, link_up: 1'b0, outstanding: '0, owed: '0, idle: 1'b1};
    end else begin
      if (cmd.enter_off) begin
        status.state <= MIRROR_OFF;
      end else if (cmd.enter_sync) begin
        status.state <= MIRROR_SYNC;
      end else if (break_now) begin
        status.state <= MIRROR_BROKEN;
      end
      if ($urandom_range(5) == 0) begin
        status.link_up <= ($urandom_range(3) != 0);
      end
      if ($urandom_range(5) == 0) begin
        status.idle        <= ($urandom_range(2) != 0);
        status.outstanding <= '0;
        status.owed        <= '0;
      end else if (!status.idle) begin
        status.outstanding <= MIRROR_COUNT_W'($urandom);
        status.owed        <= MIRROR_COUNT_W'($urandom);
      end
    end
  end

  always @(negedge clk) begin
    break_now = rst_n && (status.state == MIRROR_SYNC) && ($urandom_range(40) == 0);
    events = '0;
    if (break_now) begin
      events.cause = mirror_cause_t'($urandom_range(1, 7));
    end
    events.stale_timeout = (status.state != MIRROR_SYNC) && ($urandom_range(60) == 0);
    events.missed = ($urandom_range(30) == 0);
    held = ($urandom_range(3) == 0);
  end

  // reference registers, from the register table and its rules
  logic [   MIRROR_BASE_W-1:0] model_base;
  logic [MIRROR_TIMEOUT_W-1:0] model_timeout;
  logic [   MIRROR_EVENTS-1:0] model_status;
  logic [   MIRROR_EVENTS-1:0] model_irq_enable;
  logic [MIRROR_COUNTER_W-1:0] model_missed;
  logic [MIRROR_COUNTER_W-1:0] model_held;
  logic                        model_irq;
  logic [      APB_DATA_W-1:0] model_read_prev;

  function automatic logic address_bad(input logic [MIRROR_APB_ADDR_W-1:0] addr);
    return (addr[1:0] != 2'b00) || (addr > 8'h24);
  endfunction

  function automatic logic [APB_DATA_W-1:0] model_read(input logic [MIRROR_APB_ADDR_W-1:0] addr);
    logic [APB_DATA_W-1:0] value = '0;
    case (addr)
      8'h00:   value = 32'h4744_4D01;
      8'h04:   value[0] = (status.state != MIRROR_OFF);
      8'h0C:   value = APB_DATA_W'(model_status);
      8'h10:   value = APB_DATA_W'(model_irq_enable);
      8'h14: begin
        value[1:0]   = status.state;
        value[2]     = status.link_up;
        value[13:4]  = STATE_COUNT_W'(status.outstanding);
        value[25:16] = STATE_COUNT_W'(status.owed);
      end
      8'h18:   value = APB_DATA_W'(model_base);
      8'h1C:   value = APB_DATA_W'(model_timeout);
      8'h20:   value = model_missed;
      8'h24:   value = model_held;
      default: value = '0;
    endcase
    return value;
  endfunction

  logic                     write_done;
  logic                     read_done;
  logic                     expect_error;
  logic                     expect_sync;
  logic                     expect_off;
  logic                     accepted;
  logic [MIRROR_EVENTS-1:0] event_bits;

  always_comb begin
    write_done = apb_psel && apb_penable && apb_pready && apb_pwrite;
    read_done = apb_psel && apb_penable && apb_pready && !apb_pwrite;
    expect_error = address_bad(apb_paddr) || (apb_pstrb != 4'hF);
    expect_sync = 1'b0;
    expect_off = 1'b0;
    case (apb_paddr)
      8'h04: begin
        if (apb_pwdata[0] && (status.state == MIRROR_OFF)) begin
          expect_error = expect_error || !(status.link_up && status.idle);
          expect_sync  = 1'b1;
        end
        expect_off = !apb_pwdata[0];
      end
      8'h08: begin
        if (apb_pwdata[0]) begin
          expect_error = expect_error || !((status.state == MIRROR_BROKEN) && status.link_up && status.idle);
          expect_sync  = 1'b1;
        end
      end
      8'h18, 8'h1C: expect_error = expect_error || !((status.state == MIRROR_OFF) && status.idle);
      default: ;
    endcase
    accepted = write_done && !expect_error;
    expect_sync = accepted && expect_sync;
    expect_off = accepted && expect_off;
    event_bits = {
      events.missed, events.stale_timeout, events.cause.link_down, events.cause.timeout, events.cause.link_err
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_base       <= '0;
      model_timeout    <= 24'h10_0000;
      model_status     <= '0;
      model_irq_enable <= '0;
      model_missed     <= count_preload;
      model_held       <= count_preload;
      model_irq        <= 1'b0;
      model_read_prev  <= '0;
    end else begin
      if (accepted && (apb_paddr == 8'h18)) model_base <= apb_pwdata[11:0];
      if (accepted && (apb_paddr == 8'h1C)) model_timeout <= apb_pwdata[23:0];
      if (accepted && (apb_paddr == 8'h10)) model_irq_enable <= apb_pwdata[4:0];
      if (accepted && (apb_paddr == 8'h0C)) begin
        model_status <= (model_status & ~apb_pwdata[4:0]) | event_bits;
      end else begin
        model_status <= model_status | event_bits;
      end
      if (events.missed && (model_missed != '1)) model_missed <= model_missed + 1;
      if (held && (model_held != '1)) model_held <= model_held + 1;
      model_irq       <= ((model_status & model_irq_enable) != '0);
      model_read_prev <= model_read(apb_paddr);
    end
  end

  // compare in every cycle out of reset
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if ((mirror_irq != model_irq) || (timeout != model_timeout) || (base != model_base)) begin
        errors <= errors + 1;
        $display("ERROR %0t: irq %b/%b timeout %h/%h base %h/%h", $time, mirror_irq, model_irq, timeout, model_timeout,
                 base, model_base);
      end
      if ((cmd.enter_sync != expect_sync) || (cmd.enter_off != expect_off)) begin
        errors <= errors + 1;
        $display("ERROR %0t: command %b%b, expected %b%b", $time, cmd.enter_sync, cmd.enter_off, expect_sync,
                 expect_off);
      end
      if (write_done && (apb_pslverr != expect_error)) begin
        errors <= errors + 1;
        $display("ERROR %0t: write %h pslverr %b, expected %b", $time, apb_paddr, apb_pslverr, expect_error);
      end
      if (read_done && ((apb_pslverr != address_bad(apb_paddr)) || (apb_prdata != model_read_prev))) begin
        errors <= errors + 1;
        $display("ERROR %0t: read %h data %h pslverr %b, expected %h", $time, apb_paddr, apb_prdata, apb_pslverr,
                 model_read_prev);
      end
      if (write_done && apb_pslverr) refused <= refused + 1;
      if (read_done) reads <= reads + 1;
      if (cmd.enter_sync && (status.state == MIRROR_OFF)) enables <= enables + 1;
      if (cmd.enter_sync && (status.state == MIRROR_BROKEN)) resumes <= resumes + 1;
      if (cmd.enter_off && (status.state != MIRROR_OFF)) disables <= disables + 1;
      if (events.missed && (model_missed == '1)) saturated <= saturated + 1;
    end
  end

  task automatic apb_access(input logic write, input logic [MIRROR_APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] data, input logic [APB_DATA_W/8-1:0] strobe);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = write ? strobe : '0;
    @(negedge clk);
    apb_penable = 1'b1;
    while (!apb_pready) @(negedge clk);
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  function automatic logic [MIRROR_APB_ADDR_W-1:0] any_register();
    return MIRROR_APB_ADDR_W'(4 * $urandom_range(9));
  endfunction

  function automatic logic [APB_DATA_W/8-1:0] mostly_full();
    return ($urandom_range(15) == 0) ? 4'($urandom_range(14)) : 4'hF;
  endfunction

  // Resets in mid-traffic, one access may wait through each. The first one leaves both counters close to their
  // maximum, because the test is far too short to saturate them by counting.
  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat ($urandom_range(6000, 2000)) @(negedge clk);
    count_preload = COUNT_NEAR_FULL;
    rst_n = 1'b0;
    repeat ($urandom_range(4, 1)) @(negedge clk);
    rst_n = 1'b1;
    force u_dut.missed_q = COUNT_NEAR_FULL;
    force u_dut.held_q = COUNT_NEAR_FULL;
    #1;
    release u_dut.missed_q;
    release u_dut.held_q;
    count_preload = '0;
    repeat ($urandom_range(6000, 2000)) @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(4, 1)) @(negedge clk);
    rst_n = 1'b1;
  end

  // random firmware
  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    repeat (6) @(negedge clk);

    for (int unsigned step = 0; step < STEPS; step++) begin
      choice = $urandom_range(12);
      case (choice)
        0, 1: apb_access(1'b1, MREG_CTRL, APB_DATA_W'($urandom_range(3) != 0), mostly_full());
        2: apb_access(1'b1, MREG_CTRL, APB_DATA_W'($urandom) & ~32'h1, mostly_full());
        3, 4: apb_access(1'b1, MREG_CMD, APB_DATA_W'($urandom_range(4) != 0), mostly_full());
        5: apb_access(1'b1, MREG_STATUS, $urandom, mostly_full());
        6: apb_access(1'b1, MREG_IRQ_EN, $urandom, mostly_full());
        7: apb_access(1'b1, ($urandom_range(1) != 0) ? MREG_BASE : MREG_TIMEOUT, $urandom, mostly_full());
        8: apb_access(1'b1, any_register(), $urandom, mostly_full());
        9: apb_access($urandom_range(1) != 0, MIRROR_APB_ADDR_W'($urandom), $urandom, mostly_full());
        10, 11: apb_access(1'b0, any_register(), '0, '0);
        default: repeat ($urandom_range(8)) @(negedge clk);
      endcase
    end

    if ((errors == 0) && (refused != 0) && (enables != 0) && (resumes != 0) && (disables != 0) && (saturated != 0))
    begin
      $display("TEST PASSED: %0d reads, %0d refused, %0d enables, %0d resumes, %0d disables, %0d saturated", reads,
               refused, enables, resumes, disables, saturated);
    end else begin
      $display("TEST FAILED: %0d errors, %0d reads, %0d refused, %0d enables, %0d resumes, %0d disables, %0d saturated",
               errors, reads, refused, enables, resumes, disables, saturated);
    end
    $finish;
  end

endmodule
