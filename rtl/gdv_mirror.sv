module gdv_mirror
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // bridge memory port, axi slave
    input  logic                   bmem_awvalid,
    output logic                   bmem_awready,
    input  logic [   MEM_ID_W-1:0] bmem_awid,
    input  logic [ MEM_ADDR_W-1:0] bmem_awaddr,
    input  logic [  AXI_LEN_W-1:0] bmem_awlen,
    input  logic [ AXI_SIZE_W-1:0] bmem_awsize,
    input  logic [AXI_BURST_W-1:0] bmem_awburst,
    input  logic                   bmem_awuser,
    input  logic                   bmem_wvalid,
    output logic                   bmem_wready,
    input  logic [ MEM_DATA_W-1:0] bmem_wdata,
    input  logic [ MEM_STRB_W-1:0] bmem_wstrb,
    input  logic                   bmem_wlast,
    output logic                   bmem_bvalid,
    input  logic                   bmem_bready,
    output logic [   MEM_ID_W-1:0] bmem_bid,
    output logic [ AXI_RESP_W-1:0] bmem_bresp,
    input  logic                   bmem_arvalid,
    output logic                   bmem_arready,
    input  logic [   MEM_ID_W-1:0] bmem_arid,
    input  logic [ MEM_ADDR_W-1:0] bmem_araddr,
    input  logic [  AXI_LEN_W-1:0] bmem_arlen,
    input  logic [ AXI_SIZE_W-1:0] bmem_arsize,
    input  logic [AXI_BURST_W-1:0] bmem_arburst,
    output logic                   bmem_rvalid,
    input  logic                   bmem_rready,
    output logic [   MEM_ID_W-1:0] bmem_rid,
    output logic [ MEM_DATA_W-1:0] bmem_rdata,
    output logic [ AXI_RESP_W-1:0] bmem_rresp,
    output logic                   bmem_rlast,

    // fabric, axi master
    output logic                   mem_awvalid,
    input  logic                   mem_awready,
    output logic [   MEM_ID_W-1:0] mem_awid,
    output logic [ MEM_ADDR_W-1:0] mem_awaddr,
    output logic [  AXI_LEN_W-1:0] mem_awlen,
    output logic [ AXI_SIZE_W-1:0] mem_awsize,
    output logic [AXI_BURST_W-1:0] mem_awburst,
    output logic                   mem_awuser,
    output logic                   mem_wvalid,
    input  logic                   mem_wready,
    output logic [ MEM_DATA_W-1:0] mem_wdata,
    output logic [ MEM_STRB_W-1:0] mem_wstrb,
    output logic                   mem_wlast,
    input  logic                   mem_bvalid,
    output logic                   mem_bready,
    input  logic [   MEM_ID_W-1:0] mem_bid,
    input  logic [ AXI_RESP_W-1:0] mem_bresp,
    output logic                   mem_arvalid,
    input  logic                   mem_arready,
    output logic [   MEM_ID_W-1:0] mem_arid,
    output logic [ MEM_ADDR_W-1:0] mem_araddr,
    output logic [  AXI_LEN_W-1:0] mem_arlen,
    output logic [ AXI_SIZE_W-1:0] mem_arsize,
    output logic [AXI_BURST_W-1:0] mem_arburst,
    input  logic                   mem_rvalid,
    output logic                   mem_rready,
    input  logic [   MEM_ID_W-1:0] mem_rid,
    input  logic [ MEM_DATA_W-1:0] mem_rdata,
    input  logic [ AXI_RESP_W-1:0] mem_rresp,
    input  logic                   mem_rlast,

    // mirror link, axi write master
    output logic                   link_awvalid,
    input  logic                   link_awready,
    output logic [  LINK_ID_W-1:0] link_awid,
    output logic [LINK_ADDR_W-1:0] link_awaddr,
    output logic [  AXI_LEN_W-1:0] link_awlen,
    output logic [ AXI_SIZE_W-1:0] link_awsize,
    output logic [AXI_BURST_W-1:0] link_awburst,
    output logic                   link_awuser,
    output logic                   link_wvalid,
    input  logic                   link_wready,
    output logic [ MEM_DATA_W-1:0] link_wdata,
    output logic [ MEM_STRB_W-1:0] link_wstrb,
    output logic                   link_wlast,
    input  logic                   link_bvalid,
    output logic                   link_bready,
    input  logic [  LINK_ID_W-1:0] link_bid,
    input  logic [ AXI_RESP_W-1:0] link_bresp,
    input  logic                   mirror_link_up,

    // apb slave
    input  logic                         apb_psel,
    input  logic                         apb_penable,
    input  logic                         apb_pwrite,
    input  logic [MIRROR_APB_ADDR_W-1:0] apb_paddr,
    input  logic [       APB_DATA_W-1:0] apb_pwdata,
    input  logic [     APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [       APB_PROT_W-1:0] apb_pprot,
    output logic                         apb_pready,
    output logic [       APB_DATA_W-1:0] apb_prdata,
    output logic                         apb_pslverr,

    output logic mirror_irq
);

  logic                                  rst_sync_n;

  // overlap check
  logic                                  haz_issue_valid;
  mirror_issue_t                         haz_issue;
  logic                                  haz_regs_held;

  // fork
  logic                                  fork_haz_ready;
  // read by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  fork_regs_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // completion
  logic                                  join_haz_sync;
  logic                                  join_haz_broken;
  logic           [      MIRROR_IDS-1:0] join_haz_ring_ready;
  logic                                  join_haz_free_valid;
  logic           [  MIRROR_ENTRY_W-1:0] join_haz_free_entry;
  mirror_status_t                        join_regs_status;
  mirror_event_t                         join_regs_event;

  // registers
  mirror_cmd_t                           regs_join_cmd;
  logic           [MIRROR_TIMEOUT_W-1:0] regs_join_timeout;
  logic           [   MIRROR_BASE_W-1:0] regs_fork_base;

  // read slices
  typedef struct packed {
    logic [MEM_ID_W-1:0]    id;
    logic [MEM_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
  } ar_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0]   id;
    logic [MEM_DATA_W-1:0] data;
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
  } r_t;

  logic ar_open_q;
  ar_t ar_in;
  logic ar_push;
  logic ar_pop;
  ar_t ar_head;
  logic ar_empty;
  logic ar_full;
  // the slice is sized by its ready, not by these flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic ar_afull;
  logic [1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic r_ready_q;
  logic r_valid_q;
  r_t r_q;

  gdv_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  gdv_mirror_hazard u_hazard (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .bmem_awvalid       (bmem_awvalid),
      .bmem_awready       (bmem_awready),
      .bmem_awid          (bmem_awid),
      .bmem_awaddr        (bmem_awaddr),
      .bmem_awlen         (bmem_awlen),
      .bmem_awsize        (bmem_awsize),
      .bmem_awburst       (bmem_awburst),
      .bmem_awuser        (bmem_awuser),
      .join_haz_sync      (join_haz_sync),
      .join_haz_broken    (join_haz_broken),
      .join_haz_ring_ready(join_haz_ring_ready),
      .join_haz_free_valid(join_haz_free_valid),
      .join_haz_free_entry(join_haz_free_entry),
      .fork_haz_ready     (fork_haz_ready),
      .haz_issue_valid    (haz_issue_valid),
      .haz_issue          (haz_issue),
      .haz_regs_held      (haz_regs_held)
  );

  gdv_mirror_fork u_fork (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .haz_issue_valid(haz_issue_valid),
      .haz_issue      (haz_issue),
      .fork_haz_ready (fork_haz_ready),
      .bmem_wvalid    (bmem_wvalid),
      .bmem_wready    (bmem_wready),
      .bmem_wdata     (bmem_wdata),
      .bmem_wstrb     (bmem_wstrb),
      .bmem_wlast     (bmem_wlast),
      .mem_awvalid    (mem_awvalid),
      .mem_awready    (mem_awready),
      .mem_awid       (mem_awid),
      .mem_awaddr     (mem_awaddr),
      .mem_awlen      (mem_awlen),
      .mem_awsize     (mem_awsize),
      .mem_awburst    (mem_awburst),
      .mem_awuser     (mem_awuser),
      .mem_wvalid     (mem_wvalid),
      .mem_wready     (mem_wready),
      .mem_wdata      (mem_wdata),
      .mem_wstrb      (mem_wstrb),
      .mem_wlast      (mem_wlast),
      .link_awvalid   (link_awvalid),
      .link_awready   (link_awready),
      .link_awid      (link_awid),
      .link_awaddr    (link_awaddr),
      .link_awlen     (link_awlen),
      .link_awsize    (link_awsize),
      .link_awburst   (link_awburst),
      .link_awuser    (link_awuser),
      .link_wvalid    (link_wvalid),
      .link_wready    (link_wready),
      .link_wdata     (link_wdata),
      .link_wstrb     (link_wstrb),
      .link_wlast     (link_wlast),
      .regs_fork_base (regs_fork_base),
      .fork_regs_idle (fork_regs_idle)
  );

  gdv_mirror_join u_join (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .haz_issue_valid    (haz_issue_valid),
      .haz_issue          (haz_issue),
      .join_haz_sync      (join_haz_sync),
      .join_haz_broken    (join_haz_broken),
      .join_haz_ring_ready(join_haz_ring_ready),
      .join_haz_free_valid(join_haz_free_valid),
      .join_haz_free_entry(join_haz_free_entry),
      .mem_bvalid         (mem_bvalid),
      .mem_bready         (mem_bready),
      .mem_bid            (mem_bid),
      .mem_bresp          (mem_bresp),
      .link_bvalid        (link_bvalid),
      .link_bready        (link_bready),
      .link_bid           (link_bid),
      .link_bresp         (link_bresp),
      .bmem_bvalid        (bmem_bvalid),
      .bmem_bready        (bmem_bready),
      .bmem_bid           (bmem_bid),
      .bmem_bresp         (bmem_bresp),
      .mirror_link_up     (mirror_link_up),
      .regs_join_cmd      (regs_join_cmd),
      .regs_join_timeout  (regs_join_timeout),
      .join_regs_status   (join_regs_status),
      .join_regs_event    (join_regs_event)
  );

  gdv_mirror_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .join_regs_status (join_regs_status),
      .join_regs_event  (join_regs_event),
      .haz_regs_held    (haz_regs_held),
      .regs_join_cmd    (regs_join_cmd),
      .regs_join_timeout(regs_join_timeout),
      .regs_fork_base   (regs_fork_base),
      .mirror_irq       (mirror_irq)
  );

  // ar slice
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ar_open_q <= 1'b0;
    end else begin
      ar_open_q <= 1'b1;
    end
  end

  assign bmem_arready = ar_open_q && !ar_full;
  assign ar_in = '{id: bmem_arid, addr: bmem_araddr, len: bmem_arlen, size: bmem_arsize, burst: bmem_arburst};
  assign ar_push = bmem_arvalid && bmem_arready;
  assign ar_pop = !ar_empty && mem_arready;

  // two entries keep one AR a cycle flowing with the ready taken from flops
  gdv_fifo #(
      .WIDTH($bits(ar_t)),
      .DEPTH(2)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .flush    (1'b0),
      .push     (ar_push),
      .push_data(ar_in),
      .pop      (ar_pop),
      .head_data(ar_head),
      .empty    (ar_empty),
      .full     (ar_full),
      .afull    (ar_afull),
      .count    (ar_count)
  );

  assign mem_arvalid = !ar_empty;
  assign mem_arid    = ar_head.id;
  assign mem_araddr  = ar_head.addr;
  assign mem_arlen   = ar_head.len;
  assign mem_arsize  = ar_head.size;
  assign mem_arburst = ar_head.burst;

  // The r slice is a single register with no skid, because the bridge holds its rready high out of reset and the
  // fabric's rready is held high as well.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      r_valid_q <= mem_rvalid && r_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_rvalid && r_ready_q) begin
      r_q <= '{id: mem_rid, data: mem_rdata, resp: mem_rresp, last: mem_rlast};
    end
  end

  assign mem_rready  = r_ready_q;
  assign bmem_rvalid = r_valid_q;
  assign bmem_rid    = r_q.id;
  assign bmem_rdata  = r_q.data;
  assign bmem_rresp  = r_q.resp;
  assign bmem_rlast  = r_q.last;

  // pprot carries no meaning for this block, and rready is held high by the bridge
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot, bmem_rready};

endmodule
