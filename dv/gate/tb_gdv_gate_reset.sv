module tb_gdv_gate_reset;
  import gdv_pkg::*;
  import gdv_drain_pkg::*;
  import gdv_mirror_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 16;

  logic                                                   clk;
  logic                                                   rst_n;
  logic          [        NUM_HOSTS-1:0]                  host_link_up;
  logic          [        NUM_HOSTS-1:0]                  hin_awvalid;
  logic          [        NUM_HOSTS-1:0]                  hin_awready;
  logic          [        NUM_HOSTS-1:0][  HOST_ID_W-1:0] hin_awid;
  logic          [        NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hin_awaddr;
  logic          [        NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hin_awlen;
  logic          [        NUM_HOSTS-1:0][ AXI_SIZE_W-1:0] hin_awsize;
  logic          [        NUM_HOSTS-1:0][AXI_BURST_W-1:0] hin_awburst;
  logic          [        NUM_HOSTS-1:0][HOST_USER_W-1:0] hin_awuser;
  logic          [        NUM_HOSTS-1:0]                  hin_wvalid;
  logic          [        NUM_HOSTS-1:0]                  hin_wready;
  logic          [        NUM_HOSTS-1:0][HOST_DATA_W-1:0] hin_wdata;
  logic          [        NUM_HOSTS-1:0][HOST_STRB_W-1:0] hin_wstrb;
  logic          [        NUM_HOSTS-1:0]                  hin_wlast;
  logic          [        NUM_HOSTS-1:0]                  hin_bvalid;
  logic          [        NUM_HOSTS-1:0]                  hin_bready;
  logic          [        NUM_HOSTS-1:0][  HOST_ID_W-1:0] hin_bid;
  logic          [        NUM_HOSTS-1:0][ AXI_RESP_W-1:0] hin_bresp;
  logic          [        NUM_HOSTS-1:0]                  hin_arvalid;
  logic          [        NUM_HOSTS-1:0]                  hin_arready;
  logic          [        NUM_HOSTS-1:0][  HOST_ID_W-1:0] hin_arid;
  logic          [        NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hin_araddr;
  logic          [        NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hin_arlen;
  logic          [        NUM_HOSTS-1:0][ AXI_SIZE_W-1:0] hin_arsize;
  logic          [        NUM_HOSTS-1:0][AXI_BURST_W-1:0] hin_arburst;
  logic          [        NUM_HOSTS-1:0][HOST_USER_W-1:0] hin_aruser;
  logic          [        NUM_HOSTS-1:0]                  hin_rvalid;
  logic          [        NUM_HOSTS-1:0]                  hin_rready;
  logic          [        NUM_HOSTS-1:0][  HOST_ID_W-1:0] hin_rid;
  logic          [        NUM_HOSTS-1:0][HOST_DATA_W-1:0] hin_rdata;
  logic          [        NUM_HOSTS-1:0][ AXI_RESP_W-1:0] hin_rresp;
  logic          [        NUM_HOSTS-1:0]                  hin_rlast;
  logic          [        NUM_HOSTS-1:0]                  hout_awvalid;
  logic          [        NUM_HOSTS-1:0]                  hout_awready;
  logic          [        NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_awid;
  logic          [        NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hout_awaddr;
  logic          [        NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hout_awlen;
  logic          [        NUM_HOSTS-1:0][ AXI_SIZE_W-1:0] hout_awsize;
  logic          [        NUM_HOSTS-1:0][AXI_BURST_W-1:0] hout_awburst;
  logic          [        NUM_HOSTS-1:0]                  hout_wvalid;
  logic          [        NUM_HOSTS-1:0]                  hout_wready;
  logic          [        NUM_HOSTS-1:0][HOST_DATA_W-1:0] hout_wdata;
  logic          [        NUM_HOSTS-1:0][HOST_STRB_W-1:0] hout_wstrb;
  logic          [        NUM_HOSTS-1:0]                  hout_wlast;
  logic          [        NUM_HOSTS-1:0]                  hout_bvalid;
  logic          [        NUM_HOSTS-1:0]                  hout_bready;
  logic          [        NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_bid;
  logic          [        NUM_HOSTS-1:0][ AXI_RESP_W-1:0] hout_bresp;
  logic          [        NUM_HOSTS-1:0]                  hout_arvalid;
  logic          [        NUM_HOSTS-1:0]                  hout_arready;
  logic          [        NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_arid;
  logic          [        NUM_HOSTS-1:0][HOST_ADDR_W-1:0] hout_araddr;
  logic          [        NUM_HOSTS-1:0][  AXI_LEN_W-1:0] hout_arlen;
  logic          [        NUM_HOSTS-1:0][ AXI_SIZE_W-1:0] hout_arsize;
  logic          [        NUM_HOSTS-1:0][AXI_BURST_W-1:0] hout_arburst;
  logic          [        NUM_HOSTS-1:0]                  hout_rvalid;
  logic          [        NUM_HOSTS-1:0]                  hout_rready;
  logic          [        NUM_HOSTS-1:0][HOST_M_ID_W-1:0] hout_rid;
  logic          [        NUM_HOSTS-1:0][HOST_DATA_W-1:0] hout_rdata;
  logic          [        NUM_HOSTS-1:0][ AXI_RESP_W-1:0] hout_rresp;
  logic          [        NUM_HOSTS-1:0]                  hout_rlast;
  logic                                                   bmem_awvalid;
  logic                                                   bmem_awready;
  logic          [         MEM_ID_W-1:0]                  bmem_awid;
  logic          [       MEM_ADDR_W-1:0]                  bmem_awaddr;
  logic          [        AXI_LEN_W-1:0]                  bmem_awlen;
  logic          [       AXI_SIZE_W-1:0]                  bmem_awsize;
  logic          [      AXI_BURST_W-1:0]                  bmem_awburst;
  logic                                                   bmem_awuser;
  logic                                                   bmem_wvalid;
  logic                                                   bmem_wready;
  logic          [       MEM_DATA_W-1:0]                  bmem_wdata;
  logic          [       MEM_STRB_W-1:0]                  bmem_wstrb;
  logic                                                   bmem_wlast;
  logic                                                   bmem_bvalid;
  logic                                                   bmem_bready;
  logic          [         MEM_ID_W-1:0]                  bmem_bid;
  logic          [       AXI_RESP_W-1:0]                  bmem_bresp;
  logic                                                   bmem_arvalid;
  logic                                                   bmem_arready;
  logic          [         MEM_ID_W-1:0]                  bmem_arid;
  logic          [       MEM_ADDR_W-1:0]                  bmem_araddr;
  logic          [        AXI_LEN_W-1:0]                  bmem_arlen;
  logic          [       AXI_SIZE_W-1:0]                  bmem_arsize;
  logic          [      AXI_BURST_W-1:0]                  bmem_arburst;
  logic                                                   bmem_rvalid;
  logic                                                   bmem_rready;
  logic          [         MEM_ID_W-1:0]                  bmem_rid;
  logic          [       MEM_DATA_W-1:0]                  bmem_rdata;
  logic          [       AXI_RESP_W-1:0]                  bmem_rresp;
  logic                                                   bmem_rlast;
  logic                                                   mem_awvalid;
  logic                                                   mem_awready;
  logic          [         MEM_ID_W-1:0]                  mem_awid;
  logic          [       MEM_ADDR_W-1:0]                  mem_awaddr;
  logic          [        AXI_LEN_W-1:0]                  mem_awlen;
  logic          [       AXI_SIZE_W-1:0]                  mem_awsize;
  logic          [      AXI_BURST_W-1:0]                  mem_awburst;
  logic                                                   mem_awuser;
  logic                                                   mem_wvalid;
  logic                                                   mem_wready;
  logic          [       MEM_DATA_W-1:0]                  mem_wdata;
  logic          [       MEM_STRB_W-1:0]                  mem_wstrb;
  logic                                                   mem_wlast;
  logic                                                   mem_bvalid;
  logic                                                   mem_bready;
  logic          [         MEM_ID_W-1:0]                  mem_bid;
  logic          [       AXI_RESP_W-1:0]                  mem_bresp;
  logic                                                   mem_arvalid;
  logic                                                   mem_arready;
  logic          [         MEM_ID_W-1:0]                  mem_arid;
  logic          [       MEM_ADDR_W-1:0]                  mem_araddr;
  logic          [        AXI_LEN_W-1:0]                  mem_arlen;
  logic          [       AXI_SIZE_W-1:0]                  mem_arsize;
  logic          [      AXI_BURST_W-1:0]                  mem_arburst;
  logic                                                   mem_rvalid;
  logic                                                   mem_rready;
  logic          [         MEM_ID_W-1:0]                  mem_rid;
  logic          [       MEM_DATA_W-1:0]                  mem_rdata;
  logic          [       AXI_RESP_W-1:0]                  mem_rresp;
  logic                                                   mem_rlast;
  logic                                                   fw_awvalid;
  logic                                                   fw_awready;
  logic          [          FW_ID_W-1:0]                  fw_awid;
  logic          [        FW_ADDR_W-1:0]                  fw_awaddr;
  logic          [        AXI_LEN_W-1:0]                  fw_awlen;
  logic          [       AXI_SIZE_W-1:0]                  fw_awsize;
  logic          [      AXI_BURST_W-1:0]                  fw_awburst;
  logic                                                   fw_wvalid;
  logic                                                   fw_wready;
  logic          [        FW_DATA_W-1:0]                  fw_wdata;
  logic          [        FW_STRB_W-1:0]                  fw_wstrb;
  logic                                                   fw_wlast;
  logic                                                   fw_bvalid;
  logic                                                   fw_bready;
  logic          [          FW_ID_W-1:0]                  fw_bid;
  logic          [       AXI_RESP_W-1:0]                  fw_bresp;
  logic                                                   fw_arvalid;
  logic                                                   fw_arready;
  logic          [          FW_ID_W-1:0]                  fw_arid;
  logic          [        FW_ADDR_W-1:0]                  fw_araddr;
  logic          [        AXI_LEN_W-1:0]                  fw_arlen;
  logic          [       AXI_SIZE_W-1:0]                  fw_arsize;
  logic          [      AXI_BURST_W-1:0]                  fw_arburst;
  logic                                                   fw_rvalid;
  logic                                                   fw_rready;
  logic          [          FW_ID_W-1:0]                  fw_rid;
  logic          [        FW_DATA_W-1:0]                  fw_rdata;
  logic          [       AXI_RESP_W-1:0]                  fw_rresp;
  logic                                                   fw_rlast;
  logic                                                   apb_psel;
  logic                                                   apb_penable;
  logic                                                   apb_pwrite;
  logic          [       APB_ADDR_W-1:0]                  apb_paddr;
  logic          [       APB_DATA_W-1:0]                  apb_pwdata;
  logic          [     APB_DATA_W/8-1:0]                  apb_pstrb;
  logic          [                  2:0]                  apb_pprot;
  logic                                                   apb_pready;
  logic          [       APB_DATA_W-1:0]                  apb_prdata;
  logic                                                   apb_pslverr;
  logic                                                   drain_bridge_quiesce_req;
  logic                                                   bridge_drain_quiesce_ack;
  logic          [           HOST_W-1:0]                  drain_bridge_status_host;
  logic          [          GROUP_W-1:0]                  drain_bridge_status_group;
  drain_status_t                                          bridge_drain_status;
  logic                                                   pwr_fail_n;
  logic                                                   drain_apb_psel;
  logic                                                   drain_apb_penable;
  logic                                                   drain_apb_pwrite;
  logic          [ DRAIN_APB_ADDR_W-1:0]                  drain_apb_paddr;
  logic          [       APB_DATA_W-1:0]                  drain_apb_pwdata;
  logic          [     APB_DATA_W/8-1:0]                  drain_apb_pstrb;
  logic          [                  2:0]                  drain_apb_pprot;
  logic                                                   drain_apb_pready;
  logic          [       APB_DATA_W-1:0]                  drain_apb_prdata;
  logic                                                   drain_apb_pslverr;
  logic                                                   log_awvalid;
  logic                                                   log_awready;
  logic          [   DRAIN_AXI_ID_W-1:0]                  log_awid;
  logic          [       MEM_ADDR_W-1:0]                  log_awaddr;
  logic          [        AXI_LEN_W-1:0]                  log_awlen;
  logic          [       AXI_SIZE_W-1:0]                  log_awsize;
  logic          [      AXI_BURST_W-1:0]                  log_awburst;
  logic                                                   log_awuser;
  logic                                                   log_wvalid;
  logic                                                   log_wready;
  logic          [       MEM_DATA_W-1:0]                  log_wdata;
  logic          [       MEM_STRB_W-1:0]                  log_wstrb;
  logic                                                   log_wlast;
  logic                                                   log_bvalid;
  logic                                                   log_bready;
  logic          [   DRAIN_AXI_ID_W-1:0]                  log_bid;
  logic          [       AXI_RESP_W-1:0]                  log_bresp;
  logic                                                   drain_done;
  logic                                                   drain_ok;
  logic                                                   drain_irq;
  logic                                                   link_awvalid;
  logic                                                   link_awready;
  logic          [        LINK_ID_W-1:0]                  link_awid;
  logic          [      LINK_ADDR_W-1:0]                  link_awaddr;
  logic          [        AXI_LEN_W-1:0]                  link_awlen;
  logic          [       AXI_SIZE_W-1:0]                  link_awsize;
  logic          [      AXI_BURST_W-1:0]                  link_awburst;
  logic                                                   link_awuser;
  logic                                                   link_wvalid;
  logic                                                   link_wready;
  logic          [       MEM_DATA_W-1:0]                  link_wdata;
  logic          [       MEM_STRB_W-1:0]                  link_wstrb;
  logic                                                   link_wlast;
  logic                                                   link_bvalid;
  logic                                                   link_bready;
  logic          [        LINK_ID_W-1:0]                  link_bid;
  logic          [       AXI_RESP_W-1:0]                  link_bresp;
  logic                                                   mirror_link_up;
  logic                                                   mirror_apb_psel;
  logic                                                   mirror_apb_penable;
  logic                                                   mirror_apb_pwrite;
  logic          [MIRROR_APB_ADDR_W-1:0]                  mirror_apb_paddr;
  logic          [       APB_DATA_W-1:0]                  mirror_apb_pwdata;
  logic          [     APB_DATA_W/8-1:0]                  mirror_apb_pstrb;
  logic          [       APB_PROT_W-1:0]                  mirror_apb_pprot;
  logic                                                   mirror_apb_pready;
  logic          [       APB_DATA_W-1:0]                  mirror_apb_prdata;
  logic                                                   mirror_apb_pslverr;
  logic                                                   mirror_irq;

  int unsigned                                            errors;
  int unsigned                                            unknown_outputs;
  int unsigned                                            unknown_bits;

  // memory port through the mirroring engine
  gdv_top dut (
      .mem_awvalid(bmem_awvalid),
      .mem_awready(bmem_awready),
      .mem_awid   (bmem_awid),
      .mem_awaddr (bmem_awaddr),
      .mem_awlen  (bmem_awlen),
      .mem_awsize (bmem_awsize),
      .mem_awburst(bmem_awburst),
      .mem_awuser (bmem_awuser),
      .mem_wvalid (bmem_wvalid),
      .mem_wready (bmem_wready),
      .mem_wdata  (bmem_wdata),
      .mem_wstrb  (bmem_wstrb),
      .mem_wlast  (bmem_wlast),
      .mem_bvalid (bmem_bvalid),
      .mem_bready (bmem_bready),
      .mem_bid    (bmem_bid),
      .mem_bresp  (bmem_bresp),
      .mem_arvalid(bmem_arvalid),
      .mem_arready(bmem_arready),
      .mem_arid   (bmem_arid),
      .mem_araddr (bmem_araddr),
      .mem_arlen  (bmem_arlen),
      .mem_arsize (bmem_arsize),
      .mem_arburst(bmem_arburst),
      .mem_rvalid (bmem_rvalid),
      .mem_rready (bmem_rready),
      .mem_rid    (bmem_rid),
      .mem_rdata  (bmem_rdata),
      .mem_rresp  (bmem_rresp),
      .mem_rlast  (bmem_rlast),
      .*
  );

  // the sequencer drives the bridge's quiesce and status index, as in the appliance
  gdv_drain u_drain (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pwr_fail_n               (pwr_fail_n),
      .apb_psel                 (drain_apb_psel),
      .apb_penable              (drain_apb_penable),
      .apb_pwrite               (drain_apb_pwrite),
      .apb_paddr                (drain_apb_paddr),
      .apb_pwdata               (drain_apb_pwdata),
      .apb_pstrb                (drain_apb_pstrb),
      .apb_pprot                (drain_apb_pprot),
      .apb_pready               (drain_apb_pready),
      .apb_prdata               (drain_apb_prdata),
      .apb_pslverr              (drain_apb_pslverr),
      .drain_bridge_quiesce_req (drain_bridge_quiesce_req),
      .bridge_drain_quiesce_ack (bridge_drain_quiesce_ack),
      .drain_bridge_status_host (drain_bridge_status_host),
      .drain_bridge_status_group(drain_bridge_status_group),
      .bridge_drain_status      (bridge_drain_status),
      .log_awvalid              (log_awvalid),
      .log_awready              (log_awready),
      .log_awid                 (log_awid),
      .log_awaddr               (log_awaddr),
      .log_awlen                (log_awlen),
      .log_awsize               (log_awsize),
      .log_awburst              (log_awburst),
      .log_awuser               (log_awuser),
      .log_wvalid               (log_wvalid),
      .log_wready               (log_wready),
      .log_wdata                (log_wdata),
      .log_wstrb                (log_wstrb),
      .log_wlast                (log_wlast),
      .log_bvalid               (log_bvalid),
      .log_bready               (log_bready),
      .log_bid                  (log_bid),
      .log_bresp                (log_bresp),
      .drain_done               (drain_done),
      .drain_ok                 (drain_ok),
      .drain_irq                (drain_irq)
  );

  gdv_mirror u_mirror (
      .clk           (clk),
      .rst_n         (rst_n),
      .bmem_awvalid  (bmem_awvalid),
      .bmem_awready  (bmem_awready),
      .bmem_awid     (bmem_awid),
      .bmem_awaddr   (bmem_awaddr),
      .bmem_awlen    (bmem_awlen),
      .bmem_awsize   (bmem_awsize),
      .bmem_awburst  (bmem_awburst),
      .bmem_awuser   (bmem_awuser),
      .bmem_wvalid   (bmem_wvalid),
      .bmem_wready   (bmem_wready),
      .bmem_wdata    (bmem_wdata),
      .bmem_wstrb    (bmem_wstrb),
      .bmem_wlast    (bmem_wlast),
      .bmem_bvalid   (bmem_bvalid),
      .bmem_bready   (bmem_bready),
      .bmem_bid      (bmem_bid),
      .bmem_bresp    (bmem_bresp),
      .bmem_arvalid  (bmem_arvalid),
      .bmem_arready  (bmem_arready),
      .bmem_arid     (bmem_arid),
      .bmem_araddr   (bmem_araddr),
      .bmem_arlen    (bmem_arlen),
      .bmem_arsize   (bmem_arsize),
      .bmem_arburst  (bmem_arburst),
      .bmem_rvalid   (bmem_rvalid),
      .bmem_rready   (bmem_rready),
      .bmem_rid      (bmem_rid),
      .bmem_rdata    (bmem_rdata),
      .bmem_rresp    (bmem_rresp),
      .bmem_rlast    (bmem_rlast),
      .mem_awvalid   (mem_awvalid),
      .mem_awready   (mem_awready),
      .mem_awid      (mem_awid),
      .mem_awaddr    (mem_awaddr),
      .mem_awlen     (mem_awlen),
      .mem_awsize    (mem_awsize),
      .mem_awburst   (mem_awburst),
      .mem_awuser    (mem_awuser),
      .mem_wvalid    (mem_wvalid),
      .mem_wready    (mem_wready),
      .mem_wdata     (mem_wdata),
      .mem_wstrb     (mem_wstrb),
      .mem_wlast     (mem_wlast),
      .mem_bvalid    (mem_bvalid),
      .mem_bready    (mem_bready),
      .mem_bid       (mem_bid),
      .mem_bresp     (mem_bresp),
      .mem_arvalid   (mem_arvalid),
      .mem_arready   (mem_arready),
      .mem_arid      (mem_arid),
      .mem_araddr    (mem_araddr),
      .mem_arlen     (mem_arlen),
      .mem_arsize    (mem_arsize),
      .mem_arburst   (mem_arburst),
      .mem_rvalid    (mem_rvalid),
      .mem_rready    (mem_rready),
      .mem_rid       (mem_rid),
      .mem_rdata     (mem_rdata),
      .mem_rresp     (mem_rresp),
      .mem_rlast     (mem_rlast),
      .link_awvalid  (link_awvalid),
      .link_awready  (link_awready),
      .link_awid     (link_awid),
      .link_awaddr   (link_awaddr),
      .link_awlen    (link_awlen),
      .link_awsize   (link_awsize),
      .link_awburst  (link_awburst),
      .link_awuser   (link_awuser),
      .link_wvalid   (link_wvalid),
      .link_wready   (link_wready),
      .link_wdata    (link_wdata),
      .link_wstrb    (link_wstrb),
      .link_wlast    (link_wlast),
      .link_bvalid   (link_bvalid),
      .link_bready   (link_bready),
      .link_bid      (link_bid),
      .link_bresp    (link_bresp),
      .mirror_link_up(mirror_link_up),
      .apb_psel      (mirror_apb_psel),
      .apb_penable   (mirror_apb_penable),
      .apb_pwrite    (mirror_apb_pwrite),
      .apb_paddr     (mirror_apb_paddr),
      .apb_pwdata    (mirror_apb_pwdata),
      .apb_pstrb     (mirror_apb_pstrb),
      .apb_pprot     (mirror_apb_pprot),
      .apb_pready    (mirror_apb_pready),
      .apb_prdata    (mirror_apb_prdata),
      .apb_pslverr   (mirror_apb_pslverr),
      .mirror_irq    (mirror_irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic check_known(input string phase, input string name, input bit unknown);
    if (unknown) begin
      errors++;
      $error("%s: %s is unknown at %0t", phase, name, $time);
    end
  endtask

  task automatic check_outputs(input string phase);
    check_known(phase, "hin_awready", $isunknown(hin_awready));
    check_known(phase, "hin_wready", $isunknown(hin_wready));
    check_known(phase, "hin_bvalid", $isunknown(hin_bvalid));
    check_known(phase, "hin_arready", $isunknown(hin_arready));
    check_known(phase, "hin_rvalid", $isunknown(hin_rvalid));
    check_known(phase, "hout_awvalid", $isunknown(hout_awvalid));
    check_known(phase, "hout_wvalid", $isunknown(hout_wvalid));
    check_known(phase, "hout_bready", $isunknown(hout_bready));
    check_known(phase, "hout_arvalid", $isunknown(hout_arvalid));
    check_known(phase, "hout_rready", $isunknown(hout_rready));
    check_known(phase, "bmem_awvalid", $isunknown(bmem_awvalid));
    check_known(phase, "bmem_wvalid", $isunknown(bmem_wvalid));
    check_known(phase, "bmem_bready", $isunknown(bmem_bready));
    check_known(phase, "bmem_arvalid", $isunknown(bmem_arvalid));
    check_known(phase, "bmem_rready", $isunknown(bmem_rready));
    check_known(phase, "fw_awready", $isunknown(fw_awready));
    check_known(phase, "fw_wready", $isunknown(fw_wready));
    check_known(phase, "fw_bvalid", $isunknown(fw_bvalid));
    check_known(phase, "fw_arready", $isunknown(fw_arready));
    check_known(phase, "fw_rvalid", $isunknown(fw_rvalid));
    check_known(phase, "apb_pready", $isunknown(apb_pready));
    check_known(phase, "apb_pslverr", $isunknown(apb_pslverr));
    check_known(phase, "bridge_drain_quiesce_ack", $isunknown(bridge_drain_quiesce_ack));

    // drain sequencer
    check_known(phase, "drain_bridge_quiesce_req", $isunknown(drain_bridge_quiesce_req));
    check_known(phase, "drain_apb_pready", $isunknown(drain_apb_pready));
    check_known(phase, "drain_apb_pslverr", $isunknown(drain_apb_pslverr));
    check_known(phase, "log_awvalid", $isunknown(log_awvalid));
    check_known(phase, "log_wvalid", $isunknown(log_wvalid));
    check_known(phase, "log_bready", $isunknown(log_bready));
    check_known(phase, "drain_done", $isunknown(drain_done));
    check_known(phase, "drain_ok", $isunknown(drain_ok));
    check_known(phase, "drain_irq", $isunknown(drain_irq));

    // mirroring engine
    check_known(phase, "bmem_awready", $isunknown(bmem_awready));
    check_known(phase, "bmem_wready", $isunknown(bmem_wready));
    check_known(phase, "bmem_bvalid", $isunknown(bmem_bvalid));
    check_known(phase, "bmem_arready", $isunknown(bmem_arready));
    check_known(phase, "bmem_rvalid", $isunknown(bmem_rvalid));
    check_known(phase, "mem_awvalid", $isunknown(mem_awvalid));
    check_known(phase, "mem_wvalid", $isunknown(mem_wvalid));
    check_known(phase, "mem_bready", $isunknown(mem_bready));
    check_known(phase, "mem_arvalid", $isunknown(mem_arvalid));
    check_known(phase, "mem_rready", $isunknown(mem_rready));
    check_known(phase, "link_awvalid", $isunknown(link_awvalid));
    check_known(phase, "link_wvalid", $isunknown(link_wvalid));
    check_known(phase, "link_bready", $isunknown(link_bready));
    check_known(phase, "mirror_apb_pready", $isunknown(mirror_apb_pready));
    check_known(phase, "mirror_apb_pslverr", $isunknown(mirror_apb_pslverr));
    check_known(phase, "mirror_irq", $isunknown(mirror_irq));
  endtask

  task automatic count_unknown(input string name, input int unsigned width, input int unsigned unknown);
    if (unknown != 0) begin
      unknown_outputs++;
      unknown_bits += unknown;
      $display("note: %s holds %0d unknown bits of %0d", name, unknown, width);
    end
  endtask

  initial begin
    // every register starts unknown, and only the ports are driven
    rst_n = 1'b0;
    host_link_up = '1;
    hin_awvalid = '0;
    hin_awid = '0;
    hin_awaddr = '0;
    hin_awlen = '0;
    hin_awsize = '0;
    hin_awburst = '0;
    hin_awuser = '0;
    hin_wvalid = '0;
    hin_wdata = '0;
    hin_wstrb = '0;
    hin_wlast = '0;
    hin_bready = '1;
    hin_arvalid = '0;
    hin_arid = '0;
    hin_araddr = '0;
    hin_arlen = '0;
    hin_arsize = '0;
    hin_arburst = '0;
    hin_aruser = '0;
    hin_rready = '1;
    hout_awready = '1;
    hout_wready = '1;
    hout_bvalid = '0;
    hout_bid = '0;
    hout_bresp = '0;
    hout_arready = '1;
    hout_rvalid = '0;
    hout_rid = '0;
    hout_rdata = '0;
    hout_rresp = '0;
    hout_rlast = '0;
    mem_awready = '1;
    mem_wready = '1;
    mem_bvalid = '0;
    mem_bid = '0;
    mem_bresp = '0;
    mem_arready = '1;
    mem_rvalid = '0;
    mem_rid = '0;
    mem_rdata = '0;
    mem_rresp = '0;
    mem_rlast = '0;
    fw_awvalid = '0;
    fw_awid = '0;
    fw_awaddr = '0;
    fw_awlen = '0;
    fw_awsize = '0;
    fw_awburst = '0;
    fw_wvalid = '0;
    fw_wdata = '0;
    fw_wstrb = '0;
    fw_wlast = '0;
    fw_bready = '1;
    fw_arvalid = '0;
    fw_arid = '0;
    fw_araddr = '0;
    fw_arlen = '0;
    fw_arsize = '0;
    fw_arburst = '0;
    fw_rready = '1;
    apb_psel = '0;
    apb_penable = '0;
    apb_pwrite = '0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    pwr_fail_n = 1'b1;
    drain_apb_psel = '0;
    drain_apb_penable = '0;
    drain_apb_pwrite = '0;
    drain_apb_paddr = '0;
    drain_apb_pwdata = '0;
    drain_apb_pstrb = '0;
    drain_apb_pprot = '0;
    log_awready = '1;
    log_wready = '1;
    log_bvalid = '0;
    log_bid = '0;
    log_bresp = '0;
    link_awready = '1;
    link_wready = '1;
    link_bvalid = '0;
    link_bid = '0;
    link_bresp = '0;
    mirror_link_up = 1'b1;
    mirror_apb_psel = '0;
    mirror_apb_penable = '0;
    mirror_apb_pwrite = '0;
    mirror_apb_paddr = '0;
    mirror_apb_pwdata = '0;
    mirror_apb_pstrb = '0;
    mirror_apb_pprot = '0;

    repeat (RESET_CYCLES) @(negedge clk);
    check_outputs("in reset");

    rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(negedge clk);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      check_outputs($sformatf("cycle %0d after reset", SETTLE_CYCLES + cycle));
      @(negedge clk);
    end

    // unknown data beside a known valid is legal, so it is only counted
    count_unknown("hin_bid", $bits(hin_bid), $countbits(hin_bid, 1'bx, 1'bz));
    count_unknown("hin_bresp", $bits(hin_bresp), $countbits(hin_bresp, 1'bx, 1'bz));
    count_unknown("hin_rid", $bits(hin_rid), $countbits(hin_rid, 1'bx, 1'bz));
    count_unknown("hin_rdata", $bits(hin_rdata), $countbits(hin_rdata, 1'bx, 1'bz));
    count_unknown("hin_rresp", $bits(hin_rresp), $countbits(hin_rresp, 1'bx, 1'bz));
    count_unknown("hin_rlast", $bits(hin_rlast), $countbits(hin_rlast, 1'bx, 1'bz));
    count_unknown("hout_awid", $bits(hout_awid), $countbits(hout_awid, 1'bx, 1'bz));
    count_unknown("hout_awaddr", $bits(hout_awaddr), $countbits(hout_awaddr, 1'bx, 1'bz));
    count_unknown("hout_awlen", $bits(hout_awlen), $countbits(hout_awlen, 1'bx, 1'bz));
    count_unknown("hout_awsize", $bits(hout_awsize), $countbits(hout_awsize, 1'bx, 1'bz));
    count_unknown("hout_awburst", $bits(hout_awburst), $countbits(hout_awburst, 1'bx, 1'bz));
    count_unknown("hout_wdata", $bits(hout_wdata), $countbits(hout_wdata, 1'bx, 1'bz));
    count_unknown("hout_wstrb", $bits(hout_wstrb), $countbits(hout_wstrb, 1'bx, 1'bz));
    count_unknown("hout_wlast", $bits(hout_wlast), $countbits(hout_wlast, 1'bx, 1'bz));
    count_unknown("hout_arid", $bits(hout_arid), $countbits(hout_arid, 1'bx, 1'bz));
    count_unknown("hout_araddr", $bits(hout_araddr), $countbits(hout_araddr, 1'bx, 1'bz));
    count_unknown("hout_arlen", $bits(hout_arlen), $countbits(hout_arlen, 1'bx, 1'bz));
    count_unknown("hout_arsize", $bits(hout_arsize), $countbits(hout_arsize, 1'bx, 1'bz));
    count_unknown("hout_arburst", $bits(hout_arburst), $countbits(hout_arburst, 1'bx, 1'bz));
    count_unknown("bmem_awid", $bits(bmem_awid), $countbits(bmem_awid, 1'bx, 1'bz));
    count_unknown("bmem_awaddr", $bits(bmem_awaddr), $countbits(bmem_awaddr, 1'bx, 1'bz));
    count_unknown("bmem_awlen", $bits(bmem_awlen), $countbits(bmem_awlen, 1'bx, 1'bz));
    count_unknown("bmem_awsize", $bits(bmem_awsize), $countbits(bmem_awsize, 1'bx, 1'bz));
    count_unknown("bmem_awburst", $bits(bmem_awburst), $countbits(bmem_awburst, 1'bx, 1'bz));
    count_unknown("bmem_awuser", $bits(bmem_awuser), $countbits(bmem_awuser, 1'bx, 1'bz));
    count_unknown("bmem_wdata", $bits(bmem_wdata), $countbits(bmem_wdata, 1'bx, 1'bz));
    count_unknown("bmem_wstrb", $bits(bmem_wstrb), $countbits(bmem_wstrb, 1'bx, 1'bz));
    count_unknown("bmem_wlast", $bits(bmem_wlast), $countbits(bmem_wlast, 1'bx, 1'bz));
    count_unknown("bmem_arid", $bits(bmem_arid), $countbits(bmem_arid, 1'bx, 1'bz));
    count_unknown("bmem_araddr", $bits(bmem_araddr), $countbits(bmem_araddr, 1'bx, 1'bz));
    count_unknown("bmem_arlen", $bits(bmem_arlen), $countbits(bmem_arlen, 1'bx, 1'bz));
    count_unknown("bmem_arsize", $bits(bmem_arsize), $countbits(bmem_arsize, 1'bx, 1'bz));
    count_unknown("bmem_arburst", $bits(bmem_arburst), $countbits(bmem_arburst, 1'bx, 1'bz));
    count_unknown("fw_bid", $bits(fw_bid), $countbits(fw_bid, 1'bx, 1'bz));
    count_unknown("fw_bresp", $bits(fw_bresp), $countbits(fw_bresp, 1'bx, 1'bz));
    count_unknown("fw_rid", $bits(fw_rid), $countbits(fw_rid, 1'bx, 1'bz));
    count_unknown("fw_rdata", $bits(fw_rdata), $countbits(fw_rdata, 1'bx, 1'bz));
    count_unknown("fw_rresp", $bits(fw_rresp), $countbits(fw_rresp, 1'bx, 1'bz));
    count_unknown("fw_rlast", $bits(fw_rlast), $countbits(fw_rlast, 1'bx, 1'bz));
    count_unknown("apb_prdata", $bits(apb_prdata), $countbits(apb_prdata, 1'bx, 1'bz));
    count_unknown("bridge_drain_status", $bits(bridge_drain_status), $countbits(bridge_drain_status, 1'bx, 1'bz));
    count_unknown("drain_bridge_status_host", $bits(drain_bridge_status_host),
                  $countbits(drain_bridge_status_host, 1'bx, 1'bz));
    count_unknown("drain_bridge_status_group", $bits(drain_bridge_status_group),
                  $countbits(drain_bridge_status_group, 1'bx, 1'bz));
    count_unknown("drain_apb_prdata", $bits(drain_apb_prdata), $countbits(drain_apb_prdata, 1'bx, 1'bz));
    count_unknown("log_awid", $bits(log_awid), $countbits(log_awid, 1'bx, 1'bz));
    count_unknown("log_awaddr", $bits(log_awaddr), $countbits(log_awaddr, 1'bx, 1'bz));
    count_unknown("log_awlen", $bits(log_awlen), $countbits(log_awlen, 1'bx, 1'bz));
    count_unknown("log_awsize", $bits(log_awsize), $countbits(log_awsize, 1'bx, 1'bz));
    count_unknown("log_awburst", $bits(log_awburst), $countbits(log_awburst, 1'bx, 1'bz));
    count_unknown("log_awuser", $bits(log_awuser), $countbits(log_awuser, 1'bx, 1'bz));
    count_unknown("log_wdata", $bits(log_wdata), $countbits(log_wdata, 1'bx, 1'bz));
    count_unknown("log_wstrb", $bits(log_wstrb), $countbits(log_wstrb, 1'bx, 1'bz));
    count_unknown("log_wlast", $bits(log_wlast), $countbits(log_wlast, 1'bx, 1'bz));
    count_unknown("bmem_bid", $bits(bmem_bid), $countbits(bmem_bid, 1'bx, 1'bz));
    count_unknown("bmem_bresp", $bits(bmem_bresp), $countbits(bmem_bresp, 1'bx, 1'bz));
    count_unknown("bmem_rid", $bits(bmem_rid), $countbits(bmem_rid, 1'bx, 1'bz));
    count_unknown("bmem_rdata", $bits(bmem_rdata), $countbits(bmem_rdata, 1'bx, 1'bz));
    count_unknown("bmem_rresp", $bits(bmem_rresp), $countbits(bmem_rresp, 1'bx, 1'bz));
    count_unknown("bmem_rlast", $bits(bmem_rlast), $countbits(bmem_rlast, 1'bx, 1'bz));
    count_unknown("mem_awid", $bits(mem_awid), $countbits(mem_awid, 1'bx, 1'bz));
    count_unknown("mem_awaddr", $bits(mem_awaddr), $countbits(mem_awaddr, 1'bx, 1'bz));
    count_unknown("mem_awlen", $bits(mem_awlen), $countbits(mem_awlen, 1'bx, 1'bz));
    count_unknown("mem_awsize", $bits(mem_awsize), $countbits(mem_awsize, 1'bx, 1'bz));
    count_unknown("mem_awburst", $bits(mem_awburst), $countbits(mem_awburst, 1'bx, 1'bz));
    count_unknown("mem_awuser", $bits(mem_awuser), $countbits(mem_awuser, 1'bx, 1'bz));
    count_unknown("mem_wdata", $bits(mem_wdata), $countbits(mem_wdata, 1'bx, 1'bz));
    count_unknown("mem_wstrb", $bits(mem_wstrb), $countbits(mem_wstrb, 1'bx, 1'bz));
    count_unknown("mem_wlast", $bits(mem_wlast), $countbits(mem_wlast, 1'bx, 1'bz));
    count_unknown("mem_arid", $bits(mem_arid), $countbits(mem_arid, 1'bx, 1'bz));
    count_unknown("mem_araddr", $bits(mem_araddr), $countbits(mem_araddr, 1'bx, 1'bz));
    count_unknown("mem_arlen", $bits(mem_arlen), $countbits(mem_arlen, 1'bx, 1'bz));
    count_unknown("mem_arsize", $bits(mem_arsize), $countbits(mem_arsize, 1'bx, 1'bz));
    count_unknown("mem_arburst", $bits(mem_arburst), $countbits(mem_arburst, 1'bx, 1'bz));
    count_unknown("link_awid", $bits(link_awid), $countbits(link_awid, 1'bx, 1'bz));
    count_unknown("link_awaddr", $bits(link_awaddr), $countbits(link_awaddr, 1'bx, 1'bz));
    count_unknown("link_awlen", $bits(link_awlen), $countbits(link_awlen, 1'bx, 1'bz));
    count_unknown("link_awsize", $bits(link_awsize), $countbits(link_awsize, 1'bx, 1'bz));
    count_unknown("link_awburst", $bits(link_awburst), $countbits(link_awburst, 1'bx, 1'bz));
    count_unknown("link_awuser", $bits(link_awuser), $countbits(link_awuser, 1'bx, 1'bz));
    count_unknown("link_wdata", $bits(link_wdata), $countbits(link_wdata, 1'bx, 1'bz));
    count_unknown("link_wstrb", $bits(link_wstrb), $countbits(link_wstrb, 1'bx, 1'bz));
    count_unknown("link_wlast", $bits(link_wlast), $countbits(link_wlast, 1'bx, 1'bz));
    count_unknown("mirror_apb_prdata", $bits(mirror_apb_prdata), $countbits(mirror_apb_prdata, 1'bx, 1'bz));
    $display("data outputs with unknown bits: %0d, %0d bits in all", unknown_outputs, unknown_bits);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d unknown control outputs", errors);
      $fatal(1);
    end
  end

endmodule
