module gdv_mirror_chk
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,

    // bridge side
    input logic                   bmem_awvalid,
    input logic                   bmem_awready,
    input logic                   bmem_wvalid,
    input logic                   bmem_wready,
    input logic                   bmem_bvalid,
    input logic                   bmem_bready,
    input logic [   MEM_ID_W-1:0] bmem_bid,
    input logic [ AXI_RESP_W-1:0] bmem_bresp,
    input logic                   bmem_arvalid,
    input logic                   bmem_arready,
    input logic [   MEM_ID_W-1:0] bmem_arid,
    input logic [ MEM_ADDR_W-1:0] bmem_araddr,
    input logic [  AXI_LEN_W-1:0] bmem_arlen,
    input logic [ AXI_SIZE_W-1:0] bmem_arsize,
    input logic [AXI_BURST_W-1:0] bmem_arburst,
    input logic                   bmem_rvalid,
    input logic                   bmem_rready,
    input logic [   MEM_ID_W-1:0] bmem_rid,
    input logic [ MEM_DATA_W-1:0] bmem_rdata,
    input logic [ AXI_RESP_W-1:0] bmem_rresp,
    input logic                   bmem_rlast,

    // fabric and link
    input logic                   mem_awvalid,
    input logic                   mem_wvalid,
    input logic                   mem_bready,
    input logic                   mem_arvalid,
    input logic                   mem_arready,
    input logic [   MEM_ID_W-1:0] mem_arid,
    input logic [ MEM_ADDR_W-1:0] mem_araddr,
    input logic [  AXI_LEN_W-1:0] mem_arlen,
    input logic [ AXI_SIZE_W-1:0] mem_arsize,
    input logic [AXI_BURST_W-1:0] mem_arburst,
    input logic                   mem_rvalid,
    input logic                   mem_rready,
    input logic [   MEM_ID_W-1:0] mem_rid,
    input logic [ MEM_DATA_W-1:0] mem_rdata,
    input logic [ AXI_RESP_W-1:0] mem_rresp,
    input logic                   mem_rlast,
    input logic                   link_awvalid,
    input logic                   link_wvalid,
    input logic                   link_bready,

    input logic apb_pready,
    input logic mirror_irq
);

  localparam int unsigned AR_W = MEM_ID_W + MEM_ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;
  localparam int unsigned R_W = MEM_ID_W + MEM_DATA_W + AXI_RESP_W + 1;
  localparam int unsigned AR_SLICE_DEPTH = 2;

  // the raw reset also covers the first cycles of a simulation that starts in reset without an edge on it
  logic            reset;
  logic [AR_W-1:0] bridge_ar;
  logic [AR_W-1:0] fabric_ar;
  logic [ R_W-1:0] bridge_r;
  logic [ R_W-1:0] fabric_r;
  logic            ar_in;
  logic            ar_out;
  logic            r_in;

  assign reset     = !rst_n || !rst_sync_n;
  assign bridge_ar = {bmem_arid, bmem_araddr, bmem_arlen, bmem_arsize, bmem_arburst};
  assign fabric_ar = {mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst};
  assign bridge_r  = {bmem_rid, bmem_rdata, bmem_rresp, bmem_rlast};
  assign fabric_r  = {mem_rid, mem_rdata, mem_rresp, mem_rlast};
  assign ar_in     = bmem_arvalid && bmem_arready;
  assign ar_out    = mem_arvalid && mem_arready;
  assign r_in      = mem_rvalid && mem_rready;

  // outputs in reset
  assert property (@(posedge clk)
      reset [* 2] |-> !bmem_awready && !bmem_wready && !bmem_bvalid && !bmem_arready && !bmem_rvalid
                      && !mem_awvalid && !mem_wvalid && !mem_bready && !mem_arvalid && !mem_rready
                      && !link_awvalid && !link_wvalid && !link_bready && !apb_pready && !mirror_irq);

  // fabric and link responses are taken in every cycle out of reset but the first, whose ready is still low
  assert property (@(posedge clk) disable iff (reset) $past(rst_sync_n) |-> mem_bready && mem_rready && link_bready);
  assert property (@(posedge clk) disable iff (reset) !$past(
      rst_sync_n
  ) |-> !mem_bready && !mem_rready && !link_bready);

  // b to the bridge held until taken
  assert property (@(posedge clk) disable iff (reset) bmem_bvalid && !bmem_bready |=> bmem_bvalid && $stable(
      bmem_bid
  ) && $stable(
      bmem_bresp
  ));

  // The r slice has no skid entry, so the bridge must hold its rready high whenever a beat is offered.
  assert property (@(posedge clk) disable iff (reset) bmem_rvalid |-> bmem_rready);
  assert property (@(posedge clk) disable iff (reset) r_in |=> bmem_rvalid && (bridge_r == $past(fabric_r)));
  assert property (@(posedge clk) disable iff (reset) !r_in |=> !bmem_rvalid);

  // ar slice, in order and held until taken
  logic [AR_SLICE_DEPTH-1:0][AR_W-1:0] ar_queue_q;
  logic [               1:0]           ar_count_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ar_count_q <= '0;
    end else begin
      ar_count_q <= ar_count_q + 2'(ar_in) - 2'(ar_out);
      if (ar_out) begin
        ar_queue_q[0] <= ar_queue_q[1];
      end
      if (ar_in) begin
        ar_queue_q[ar_count_q-2'(ar_out)] <= bridge_ar;
      end
    end
  end

  assert property (@(posedge clk) disable iff (reset) ar_count_q <= 2'(AR_SLICE_DEPTH));
  assert property (@(posedge clk) disable iff (reset) mem_arvalid == (ar_count_q != '0));
  assert property (@(posedge clk) disable iff (reset) mem_arvalid |-> fabric_ar == ar_queue_q[0]);
  assert property (@(posedge clk) disable iff (reset) mem_arvalid && !mem_arready |=> mem_arvalid && $stable(
      fabric_ar
  ));
  assert property (@(posedge clk) disable iff (reset) $past(
      rst_sync_n
  ) && (ar_count_q < 2'(AR_SLICE_DEPTH)) |-> bmem_arready);

  // slices at full rate, and resets met in traffic
  ar_stream :
  cover property (@(posedge clk) disable iff (reset) (ar_in && ar_out) [* 4]);
  r_stream :
  cover property (@(posedge clk) disable iff (reset) r_in [* 4]);
  ar_backpressure :
  cover property (@(posedge clk) disable iff (reset) bmem_arvalid && !bmem_arready);
  b_backpressure :
  cover property (@(posedge clk) disable iff (reset) bmem_bvalid && !bmem_bready);
  reset_in_writes :
  cover property (@(posedge clk) !reset && (mem_awvalid || mem_wvalid || link_awvalid || link_wvalid) ##1 reset);
  reset_in_reads :
  cover property (@(posedge clk) !reset && (mem_arvalid || bmem_rvalid) ##1 reset);
  access_after_reset :
  cover property (@(posedge clk) $rose(rst_n) ##1 (bmem_awvalid || bmem_wvalid || bmem_arvalid));

endmodule

bind gdv_mirror gdv_mirror_chk u_chk (.*);
