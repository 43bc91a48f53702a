module gdv_mirror_fork
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
#(
    parameter int unsigned LINK_AW_DEPTH  = 4,
    parameter int unsigned DECISION_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // writes leaving the overlap check
    input  logic          haz_issue_valid,
    // the table entry is for the completion side
    /* verilator lint_off UNUSEDSIGNAL */
    input  mirror_issue_t haz_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          fork_haz_ready,

    // bridge w
    input  logic                  bmem_wvalid,
    output logic                  bmem_wready,
    input  logic [MEM_DATA_W-1:0] bmem_wdata,
    input  logic [MEM_STRB_W-1:0] bmem_wstrb,
    input  logic                  bmem_wlast,

    // fabric aw and w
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

    // link aw and w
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

    // configuration and status
    input  logic [MIRROR_BASE_W-1:0] regs_fork_base,
    output logic                     fork_regs_idle
);

  localparam int unsigned LINK_BEATS = MIRROR_LINK_BEATS;
  localparam int unsigned LINK_PTR_W = (LINK_BEATS > 1) ? $clog2(LINK_BEATS) : 1;
  localparam int unsigned LINK_COUNT_W = $clog2(LINK_BEATS + 1);
  localparam int unsigned LINK_RAM_W = MEM_DATA_W + MEM_STRB_W;
  localparam int unsigned LINK_AW_COUNT_W = $clog2(LINK_AW_DEPTH + 1);
  localparam int unsigned DECISION_COUNT_W = $clog2(DECISION_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(DECISION_DEPTH + LINK_BEATS + 2);

  typedef struct packed {
    logic [LINK_ID_W-1:0]   id;
    logic [LINK_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
  } link_aw_t;

  typedef struct packed {
    logic [MEM_DATA_W-1:0] data;
    logic [MEM_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  function automatic logic [LINK_PTR_W-1:0] ptr_next(input logic [LINK_PTR_W-1:0] ptr);
    return (ptr == LINK_PTR_W'(LINK_BEATS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic                              open_q;

  // aw side
  logic                              issue_mirrored;
  logic                              aw_valid_q;
  mirror_aw_t                        aw_q;
  link_aw_t                          link_aw_push;
  link_aw_t                          link_aw_head;
  logic                              link_aw_pop;
  logic                              link_aw_empty;
  logic                              link_aw_full;
  // the queue is sized by the ready below, not by its almost-full flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              link_aw_afull;
  logic       [ LINK_AW_COUNT_W-1:0] link_aw_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // burst decisions in aw order
  logic                              decision_pop;
  logic                              decision_mirrored;
  logic                              decision_empty;
  logic                              decision_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              decision_afull;
  logic       [DECISION_COUNT_W-1:0] decision_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // bridge w
  wbeat_t                            w_beat;
  logic                              w_take;
  logic                              w_take_link;

  // fabric w
  logic                              fab_pop;
  logic                              fab_out_valid_q;
  wbeat_t                            fab_out_q;
  logic                              fab_skid_valid_q;
  wbeat_t                            fab_skid_q;

  // link w
  logic       [    LINK_COUNT_W-1:0] link_count_q;
  logic                              link_in_valid_q;
  wbeat_t                            link_in_q;
  logic                              link_pop;
  logic                              link_out_free;
  logic                              link_aw_offer;
  logic                              link_aw_seen_q;
  logic       [        CREDIT_W-1:0] link_credit_q;
  logic                              launch_ok;
  logic                              launch;
  logic                              launch_last;
  logic                              bypass;
  logic                              ram_wr_en;
  logic       [      LINK_PTR_W-1:0] ram_wr_ptr_q;
  logic       [      LINK_PTR_W-1:0] ram_rd_ptr_q;
  logic       [    LINK_COUNT_W-1:0] ram_count_q;
  logic       [      LINK_BEATS-1:0] ram_last_q;
  logic       [      LINK_RAM_W-1:0] ram_rd_data;
  logic       [                 1:0] link_occupancy;
  logic                              read_go;
  logic                              read_pending_q;
  logic                              read_pending_last_q;
  wbeat_t                            link_ram_beat;
  logic                              link_out_valid_q;
  wbeat_t                            link_out_q;
  logic                              link_skid_valid_q;
  wbeat_t                            link_skid_q;

  // nothing is taken through reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // mem_awready reaches the overlap check's issue late in its cycle, so a write can leave in the cycle its
  // predecessor's AW is taken and the fabric AW register still sees one write per cycle
  assign fork_haz_ready = open_q && (!aw_valid_q || mem_awready) && !link_aw_full && !decision_full;
  assign issue_mirrored = haz_issue_valid && (haz_issue.kind == KIND_MIRRORED);

  // fabric aw register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (haz_issue_valid) begin
      aw_valid_q <= 1'b1;
    end else if (mem_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (haz_issue_valid) begin
      aw_q <= haz_issue.aw;
    end
  end

  assign mem_awvalid = aw_valid_q;
  assign mem_awid = aw_q.id;
  assign mem_awaddr = aw_q.addr;
  assign mem_awlen = aw_q.len;
  assign mem_awsize = aw_q.size;
  assign mem_awburst = aw_q.burst;
  assign mem_awuser = aw_q.persistent;

  // link aw queue, the partner address taken with the write
  assign link_aw_push = '{
          id: haz_issue.aw.id,
          addr: {regs_fork_base, haz_issue.aw.addr},
          len: haz_issue.aw.len,
          size: haz_issue.aw.size,
          burst: haz_issue.aw.burst
      };
  assign link_aw_pop = !link_aw_empty && link_awready;

  gdv_fifo #(
      .WIDTH($bits(link_aw_t)),
      .DEPTH(LINK_AW_DEPTH)
  ) u_link_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue_mirrored),
      .push_data(link_aw_push),
      .pop      (link_aw_pop),
      .head_data(link_aw_head),
      .empty    (link_aw_empty),
      .full     (link_aw_full),
      .afull    (link_aw_afull),
      .count    (link_aw_count)
  );

  assign link_awvalid = !link_aw_empty;
  assign link_awid    = link_aw_head.id;
  assign link_awaddr  = link_aw_head.addr;
  assign link_awlen   = link_aw_head.len;
  assign link_awsize  = link_aw_head.size;
  assign link_awburst = link_aw_head.burst;
  assign link_awuser  = 1'b1;

  // one decision per burst, taken off with its last beat
  assign decision_pop = w_take && bmem_wlast;

  gdv_fifo #(
      .WIDTH(1),
      .DEPTH(DECISION_DEPTH)
  ) u_decision (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (haz_issue_valid),
      .push_data(issue_mirrored),
      .pop      (decision_pop),
      .head_data(decision_mirrored),
      .empty    (decision_empty),
      .full     (decision_full),
      .afull    (decision_afull),
      .count    (decision_count)
  );

  // bridge w, ready from flops
  assign bmem_wready = !decision_empty && !fab_skid_valid_q &&
      (!decision_mirrored || (link_count_q != LINK_COUNT_W'(LINK_BEATS)));
  assign w_take = bmem_wvalid && bmem_wready;
  assign w_take_link = w_take && decision_mirrored;
  assign w_beat = '{data: bmem_wdata, strb: bmem_wstrb, last: bmem_wlast};

  // fabric w register and skid entry
  assign fab_pop = fab_out_valid_q && mem_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_out_valid_q  <= 1'b0;
      fab_skid_valid_q <= 1'b0;
    end else begin
      if (!fab_out_valid_q || fab_pop) begin
        fab_out_valid_q  <= fab_skid_valid_q || w_take;
        fab_skid_valid_q <= 1'b0;
      end else if (w_take) begin
        fab_skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((!fab_out_valid_q || fab_pop) && (fab_skid_valid_q || w_take)) begin
      fab_out_q <= fab_skid_valid_q ? fab_skid_q : w_beat;
    end
    if (w_take && fab_out_valid_q && !fab_pop) begin
      fab_skid_q <= w_beat;
    end
  end

  assign mem_wvalid = fab_out_valid_q;
  assign mem_wdata  = fab_out_q.data;
  assign mem_wstrb  = fab_out_q.strb;
  assign mem_wlast  = fab_out_q.last;

  // link beats held anywhere in the fork
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_count_q <= '0;
    end else if (w_take_link != link_pop) begin
      link_count_q <= w_take_link ? link_count_q + 1'b1 : link_count_q - 1'b1;
    end
  end

  // link input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_in_valid_q <= 1'b0;
    end else begin
      link_in_valid_q <= w_take_link;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take_link) begin
      link_in_q <= w_beat;
    end
  end

  // A beat starts towards the link only once its burst's AW has been offered there. The credit counts AWs
  // offered whose bursts have not yet started their last beat.
  assign link_aw_offer = link_awvalid && !link_aw_seen_q;
  assign launch_ok = (link_credit_q != '0) || link_aw_offer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_aw_seen_q <= 1'b0;
      link_credit_q  <= '0;
    end else begin
      link_aw_seen_q <= link_awvalid && !link_awready;
      if (link_aw_offer || (launch && launch_last)) begin
        link_credit_q <= link_credit_q + CREDIT_W'(link_aw_offer) - CREDIT_W'(launch && launch_last);
      end
    end
  end

  // The input beat goes straight to the output when nothing older waits, and into the buffer otherwise.
  assign link_pop = link_out_valid_q && link_wready;
  assign link_out_free = !link_out_valid_q || link_pop;
  assign bypass = link_in_valid_q && (ram_count_q == '0) && !read_pending_q && !link_skid_valid_q &&
      link_out_free && launch_ok;
  assign ram_wr_en = link_in_valid_q && !bypass;

  // buffer reads, at most two beats ahead of link w
  assign link_occupancy = 2'(link_out_valid_q) + 2'(link_skid_valid_q) + 2'(read_pending_q);
  assign read_go = (ram_count_q != '0) && launch_ok && ((link_occupancy < 2'd2) || ((link_occupancy == 2'd2) && link_pop));
  assign launch = bypass || read_go;
  assign launch_last = bypass ? link_in_q.last : ram_last_q[ram_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_ptr_q        <= '0;
      ram_rd_ptr_q        <= '0;
      ram_count_q         <= '0;
      read_pending_q      <= 1'b0;
      read_pending_last_q <= 1'b0;
    end else begin
      if (ram_wr_en) begin
        ram_wr_ptr_q <= ptr_next(ram_wr_ptr_q);
      end
      if (read_go) begin
        ram_rd_ptr_q        <= ptr_next(ram_rd_ptr_q);
        read_pending_last_q <= ram_last_q[ram_rd_ptr_q];
      end
      if (ram_wr_en != read_go) begin
        ram_count_q <= ram_wr_en ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      read_pending_q <= read_go;
    end
  end

  // last flags beside the ram, so that data and strobes fill the macro columns exactly
  always_ff @(posedge clk) begin
    if (ram_wr_en) begin
      ram_last_q[ram_wr_ptr_q] <= link_in_q.last;
    end
  end

  gdv_ram_1r1w #(
      .WIDTH(LINK_RAM_W),
      .DEPTH(LINK_BEATS)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_ptr_q),
      .wr_data({link_in_q.data, link_in_q.strb}),
      .rd_en  (read_go),
      .rd_addr(ram_rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  assign link_ram_beat = '{
          data: ram_rd_data[LINK_RAM_W-1:MEM_STRB_W],
          strb: ram_rd_data[MEM_STRB_W-1:0],
          last: read_pending_last_q
      };

  // link w register and skid entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_out_valid_q  <= 1'b0;
      link_skid_valid_q <= 1'b0;
    end else begin
      if (link_out_free) begin
        link_out_valid_q  <= link_skid_valid_q || read_pending_q || bypass;
        link_skid_valid_q <= 1'b0;
      end else if (read_pending_q) begin
        link_skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_out_free && (link_skid_valid_q || read_pending_q || bypass)) begin
      if (link_skid_valid_q) begin
        link_out_q <= link_skid_q;
      end else if (read_pending_q) begin
        link_out_q <= link_ram_beat;
      end else begin
        link_out_q <= link_in_q;
      end
    end
    if (read_pending_q && !link_out_free) begin
      link_skid_q <= link_ram_beat;
    end
  end

  assign link_wvalid = link_out_valid_q;
  assign link_wdata = link_out_q.data;
  assign link_wstrb = link_out_q.strb;
  assign link_wlast = link_out_q.last;

  assign fork_regs_idle = !aw_valid_q && link_aw_empty && decision_empty && !fab_out_valid_q && !fab_skid_valid_q &&
      (link_count_q == '0);

endmodule
