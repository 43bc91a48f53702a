module tb_gdv_drain;
  import gdv_pkg::*;
  import gdv_drain_pkg::*;

  localparam int unsigned STEPS = 4000;
  localparam int unsigned LIMIT_MAX = 2;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        pwr_fail_n = 1'b1;
  logic                        apb_psel = 1'b0;
  logic                        apb_penable = 1'b0;
  logic                        apb_pwrite = 1'b0;
  logic [DRAIN_APB_ADDR_W-1:0] apb_paddr = '0;
  logic [      APB_DATA_W-1:0] apb_pwdata = '0;
  logic [    APB_DATA_W/8-1:0] apb_pstrb = '0;
  logic                        apb_pready;
  logic [      APB_DATA_W-1:0] apb_prdata;
  logic                        apb_pslverr;
  logic                        quiesce_req;
  logic                        quiesce_ack = 1'b0;
  logic [          HOST_W-1:0] status_host;
  logic [         GROUP_W-1:0] status_group;
  drain_status_t               status = '0;
  logic                        log_awvalid;
  logic                        log_awready = 1'b0;
  logic [  DRAIN_AXI_ID_W-1:0] log_awid;
  logic                        log_wvalid;
  logic                        log_wready = 1'b0;
  logic                        log_wlast;
  logic                        log_bvalid = 1'b0;
  logic                        log_bready;
  logic [  DRAIN_AXI_ID_W-1:0] log_bid = '0;
  logic [      AXI_RESP_W-1:0] log_bresp = '0;
  logic                        drain_done;
  logic                        drain_ok;
  logic                        drain_irq;

  int unsigned                 seed = 1;
  int unsigned                 drains = 0;
  int unsigned                 releases = 0;

  always #5 clk = !clk;

  /* verilator lint_off PINCONNECTEMPTY */
  gdv_drain u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pwr_fail_n               (pwr_fail_n),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                ('0),
      .apb_pready               (apb_pready),
      .apb_prdata               (apb_prdata),
      .apb_pslverr              (apb_pslverr),
      .drain_bridge_quiesce_req (quiesce_req),
      .bridge_drain_quiesce_ack (quiesce_ack),
      .drain_bridge_status_host (status_host),
      .drain_bridge_status_group(status_group),
      .bridge_drain_status      (status),
      .log_awvalid              (log_awvalid),
      .log_awready              (log_awready),
      .log_awid                 (log_awid),
      .log_awaddr               (),
      .log_awlen                (),
      .log_awsize               (),
      .log_awburst              (),
      .log_awuser               (),
      .log_wvalid               (log_wvalid),
      .log_wready               (log_wready),
      .log_wdata                (),
      .log_wstrb                (),
      .log_wlast                (log_wlast),
      .log_bvalid               (log_bvalid),
      .log_bready               (log_bready),
      .log_bid                  (log_bid),
      .log_bresp                (log_bresp),
      .drain_done               (drain_done),
      .drain_ok                 (drain_ok),
      .drain_irq                (drain_irq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // bridge acknowledge, which rises at random once the request has been high two cycles
  logic request_q = 1'b0;

  always_ff @(posedge clk) begin
    request_q <= quiesce_req;
    if (!quiesce_req) begin
      quiesce_ack <= 1'b0;
    end else if (!quiesce_ack && request_q) begin
      quiesce_ack <= ($urandom_range(3) == 0);
    end
  end

  // log slave, with a response for each burst once its aw and last w are taken
  logic [DRAIN_AXI_ID_W-1:0] aw_ids[$];
  logic [DRAIN_AXI_ID_W-1:0] b_ids[$];
  int unsigned               w_lasts = 0;
  logic                      aw_taken = 1'b0;
  logic [DRAIN_AXI_ID_W-1:0] aw_taken_id = '0;
  logic                      w_last_taken = 1'b0;
  logic                      b_taken = 1'b0;

  always_ff @(posedge clk) begin
    aw_taken     <= log_awvalid && log_awready;
    aw_taken_id  <= log_awid;
    w_last_taken <= log_wvalid && log_wready && log_wlast;
    b_taken      <= log_bvalid && log_bready;
  end

  always @(negedge clk) begin
    if (aw_taken) aw_ids.push_back(aw_taken_id);
    if (w_last_taken) w_lasts++;
    if (b_taken) void'(b_ids.pop_front());
    while ((aw_ids.size() != 0) && (w_lasts != 0)) begin
      b_ids.push_back(aw_ids.pop_front());
      w_lasts--;
    end
    log_awready = ($urandom_range(2) != 0);
    log_wready  = ($urandom_range(2) != 0);
    log_bvalid  = (b_ids.size() != 0) && ($urandom_range(3) == 0);
    log_bid     = (b_ids.size() != 0) ? b_ids[0] : '0;
    log_bresp   = ($urandom_range(7) == 0) ? RESP_SLVERR : RESP_OKAY;
    status      = drain_status_t'($bits(drain_status_t)'({$urandom(), $urandom()}));
  end

  // power-fail warnings of random length
  initial begin
    forever begin
      repeat ($urandom_range(400, 40)) @(negedge clk);
      pwr_fail_n = 1'b0;
      repeat ($urandom_range(30, 1)) @(negedge clk);
      pwr_fail_n = 1'b1;
    end
  end

  task automatic apb_access(input logic write, input logic [DRAIN_APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = '1;
    @(negedge clk);
    apb_penable = 1'b1;
    while (!apb_pready) @(negedge clk);
    if (write && (addr == DREG_CMD) && !apb_pslverr) begin
      if (data[CMD_START]) drains++;
      if (data[CMD_RELEASE]) releases++;
    end
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  function automatic logic [APB_DATA_W-1:0] small_value();
    return APB_DATA_W'($urandom_range(LIMIT_MAX));
  endfunction

  // limits first, then random commands, configuration and reads
  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    apb_access(1'b1, DREG_FILTER, small_value());
    apb_access(1'b1, DREG_LIMIT, small_value());
    apb_access(1'b1, DREG_LOG_LIMIT, small_value());

    for (int unsigned step = 0; step < STEPS; step++) begin
      case ($urandom_range(9))
        0: apb_access(1'b1, DREG_CTRL, APB_DATA_W'($urandom_range(3)));
        1, 2: apb_access(1'b1, DREG_CMD, APB_DATA_W'(1 << CMD_START));
        3, 4, 5: apb_access(1'b1, DREG_CMD, APB_DATA_W'(1 << CMD_RELEASE));
        6: apb_access(1'b1, DREG_FILTER + DRAIN_APB_ADDR_W'(4 * $urandom_range(2)), small_value());
        7: apb_access(1'b0, DREG_STATE, '0);
        8: apb_access(1'b1, DREG_STATUS, '1);
        default: repeat ($urandom_range(20)) @(negedge clk);
      endcase
    end

    if ((drains != 0) && (releases != 0)) begin
      $display("TEST PASSED: %0d started, %0d released", drains, releases);
    end else begin
      $display("TEST FAILED: %0d started, %0d released", drains, releases);
    end
    $finish;
  end

endmodule
