module gdv_mirror_fork_chk
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
#(
    parameter  int unsigned LINK_AW_DEPTH  = 4,
    parameter  int unsigned DECISION_DEPTH = 8,
    localparam int unsigned LINK_COUNT_W   = $clog2(MIRROR_LINK_BEATS + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           haz_issue_valid,
    // the table entry is not followed here
    /* verilator lint_off UNUSEDSIGNAL */
    input mirror_issue_t                  haz_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           fork_haz_ready,
    input logic                           bmem_wvalid,
    input logic                           bmem_wready,
    input logic          [MEM_DATA_W-1:0] bmem_wdata,
    input logic          [MEM_STRB_W-1:0] bmem_wstrb,
    input logic                           bmem_wlast,

    input logic                   mem_awvalid,
    input logic                   mem_awready,
    input logic [   MEM_ID_W-1:0] mem_awid,
    input logic [ MEM_ADDR_W-1:0] mem_awaddr,
    input logic [  AXI_LEN_W-1:0] mem_awlen,
    input logic [ AXI_SIZE_W-1:0] mem_awsize,
    input logic [AXI_BURST_W-1:0] mem_awburst,
    input logic                   mem_awuser,
    input logic                   mem_wvalid,
    input logic                   mem_wready,
    input logic [ MEM_DATA_W-1:0] mem_wdata,
    input logic [ MEM_STRB_W-1:0] mem_wstrb,
    input logic                   mem_wlast,

    input logic                   link_awvalid,
    input logic                   link_awready,
    input logic [  LINK_ID_W-1:0] link_awid,
    input logic [LINK_ADDR_W-1:0] link_awaddr,
    input logic [  AXI_LEN_W-1:0] link_awlen,
    input logic [ AXI_SIZE_W-1:0] link_awsize,
    input logic [AXI_BURST_W-1:0] link_awburst,
    input logic                   link_awuser,
    input logic                   link_wvalid,
    input logic                   link_wready,
    input logic [ MEM_DATA_W-1:0] link_wdata,
    input logic [ MEM_STRB_W-1:0] link_wstrb,
    input logic                   link_wlast,

    input logic [MIRROR_BASE_W-1:0] regs_fork_base,
    input logic                     fork_regs_idle,

    // inside the fork
    input logic                    decision_mirrored,
    input logic                    decision_empty,
    input logic                    link_aw_full,
    input logic                    fab_out_valid_q,
    input logic                    fab_skid_valid_q,
    input logic [LINK_COUNT_W-1:0] link_count_q,
    input logic [LINK_COUNT_W-1:0] ram_count_q,
    input logic                    ram_wr_en,
    input logic                    read_go,
    input logic                    read_pending_q,
    input logic                    bypass,
    input logic                    link_out_valid_q,
    input logic                    link_skid_valid_q
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned FABRIC = 0;
  localparam int unsigned LINK = 1;
  localparam int unsigned AW_W = LINK_ID_W + LINK_ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + 1;
  localparam int unsigned BEAT_W = MEM_DATA_W + MEM_STRB_W + 1;

  // Expected AWs and beats per side, in order. The queues are deeper than anything the fork can hold, and an
  // overflow is an error of its own.
  localparam int unsigned QUEUE_DEPTH = 2 * (DECISION_DEPTH + LINK_AW_DEPTH + MIRROR_LINK_BEATS);
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic                             reset;
  logic                             w_take;
  logic                             w_take_link;
  logic [  AW_W-1:0]                issue_fabric_aw;
  logic [  AW_W-1:0]                issue_link_aw;
  logic [BEAT_W-1:0]                bridge_beat;

  logic [ SIDES-1:0]                aw_valid;
  logic [ SIDES-1:0]                aw_ready;
  logic [ SIDES-1:0][     AW_W-1:0] aw_payload;
  logic [ SIDES-1:0][AXI_LEN_W-1:0] aw_len;
  logic [ SIDES-1:0]                w_valid;
  logic [ SIDES-1:0]                w_ready;
  logic [ SIDES-1:0][   BEAT_W-1:0] w_payload;
  logic [ SIDES-1:0]                aw_push;
  logic [ SIDES-1:0][     AW_W-1:0] aw_push_payload;
  logic [ SIDES-1:0]                beat_push;

  // The first edge is skipped too, because a simulation can start in reset with the synchronized reset still at
  // its random start value.
  logic                             first_edge_done = 1'b0;

  always @(posedge clk) begin
    first_edge_done <= 1'b1;
  end

  assign reset = !rst_n || !first_edge_done;
  assign w_take = bmem_wvalid && bmem_wready;
  assign w_take_link = w_take && decision_mirrored;
  assign bridge_beat = {bmem_wdata, bmem_wstrb, bmem_wlast};
  assign issue_fabric_aw = {
    LINK_ID_W'(haz_issue.aw.id),
    LINK_ADDR_W'(haz_issue.aw.addr),
    haz_issue.aw.len,
    haz_issue.aw.size,
    haz_issue.aw.burst,
    haz_issue.aw.persistent
  };
  assign issue_link_aw = {
    haz_issue.aw.id, regs_fork_base, haz_issue.aw.addr, haz_issue.aw.len, haz_issue.aw.size, haz_issue.aw.burst, 1'b1
  };

  // both sides in one form
  assign aw_valid = {link_awvalid, mem_awvalid};
  assign aw_ready = {link_awready, mem_awready};
  assign aw_payload[FABRIC] = {
    LINK_ID_W'(mem_awid), LINK_ADDR_W'(mem_awaddr), mem_awlen, mem_awsize, mem_awburst, mem_awuser
  };
  assign aw_payload[LINK] = {link_awid, link_awaddr, link_awlen, link_awsize, link_awburst, link_awuser};
  assign aw_len = {link_awlen, mem_awlen};
  assign w_valid = {link_wvalid, mem_wvalid};
  assign w_ready = {link_wready, mem_wready};
  assign w_payload[FABRIC] = {mem_wdata, mem_wstrb, mem_wlast};
  assign w_payload[LINK] = {link_wdata, link_wstrb, link_wlast};
  assign aw_push = {haz_issue_valid && (haz_issue.kind == KIND_MIRRORED), haz_issue_valid};
  assign aw_push_payload[FABRIC] = issue_fabric_aw;
  assign aw_push_payload[LINK] = issue_link_aw;
  assign beat_push = {w_take_link, w_take};

  // issue contract and the fabric aw register
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |-> fork_haz_ready);
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |-> !mem_awvalid);
  assert property (@(posedge clk) disable iff (reset) haz_issue_valid |=> mem_awvalid && (aw_payload[FABRIC] == $past(
      issue_fabric_aw
  )));
  assert property (@(posedge clk) disable iff (reset) fork_haz_ready |-> (!mem_awvalid || mem_awready) && !link_aw_full);

  // w taken only behind its burst's aw, and only with room on the sides it goes to
  assert property (@(posedge clk) disable iff (reset) bmem_wready |-> !decision_empty && !fab_skid_valid_q);
  assert property (@(posedge clk) disable iff (reset)
      bmem_wready && decision_mirrored |-> link_count_q < LINK_COUNT_W'(MIRROR_LINK_BEATS));

  // outputs in reset, from its second cycle because a simulation can start in reset without an edge on it
  assert property (@(posedge clk)
      !rst_n [* 2] |-> !fork_haz_ready && !bmem_wready && !mem_awvalid && !mem_wvalid && !link_awvalid && !link_wvalid);

  // bursts taken from the bridge against bursts issued
  logic [QUEUE_COUNT_W-1:0] bursts_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open_q <= '0;
    end else begin
      bursts_open_q <= bursts_open_q + QUEUE_COUNT_W'(haz_issue_valid) - QUEUE_COUNT_W'(w_take && bmem_wlast);
    end
  end

  assert property (@(posedge clk) disable iff (reset) w_take |-> bursts_open_q != '0);

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    logic aw_fire;
    logic w_fire;
    logic aw_pending_q;
    logic aw_offer;

    // handshake rules
    assign aw_fire = aw_valid[s] && aw_ready[s];
    assign w_fire  = w_valid[s] && w_ready[s];

    assert property (@(posedge clk) disable iff (reset) aw_valid[s] && !aw_ready[s] |=> aw_valid[s] && $stable(
        aw_payload[s]
    ));
    assert property (@(posedge clk) disable iff (reset) w_valid[s] && !w_ready[s] |=> w_valid[s] && $stable(
        w_payload[s]
    ));

    // aws in issue order with their payload
    logic [  QUEUE_DEPTH-1:0][AW_W-1:0] aw_queue_q;
    logic [  QUEUE_PTR_W-1:0]           aw_wr_q;
    logic [  QUEUE_PTR_W-1:0]           aw_rd_q;
    logic [QUEUE_COUNT_W-1:0]           aw_count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aw_wr_q    <= '0;
        aw_rd_q    <= '0;
        aw_count_q <= '0;
      end else begin
        if (aw_push[s]) begin
          aw_queue_q[aw_wr_q] <= aw_push_payload[s];
          aw_wr_q <= (aw_wr_q == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : aw_wr_q + 1'b1;
        end
        if (aw_fire) begin
          aw_rd_q <= (aw_rd_q == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : aw_rd_q + 1'b1;
        end
        aw_count_q <= aw_count_q + QUEUE_COUNT_W'(aw_push[s]) - QUEUE_COUNT_W'(aw_fire);
      end
    end

    assert property (@(posedge clk) disable iff (reset) aw_push[s] |-> aw_count_q < QUEUE_COUNT_W'(QUEUE_DEPTH));
    assert property (@(posedge clk) disable iff (reset) aw_valid[s] |-> aw_count_q != '0);
    assert property (@(posedge clk) disable iff (reset) aw_valid[s] |-> aw_payload[s] == aw_queue_q[aw_rd_q]);

    // lengths of offered aws, waiting for their w beats
    logic [  QUEUE_DEPTH-1:0][AXI_LEN_W-1:0] len_queue_q;
    logic [  QUEUE_PTR_W-1:0]                len_wr_q;
    logic [  QUEUE_PTR_W-1:0]                len_rd_q;
    logic [QUEUE_COUNT_W-1:0]                len_count_q;
    logic [    AXI_LEN_W-1:0]                beat_q;
    logic                                    burst_end;

    assign aw_offer  = aw_valid[s] && !aw_pending_q;
    assign burst_end = w_fire && w_payload[s][0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aw_pending_q <= 1'b0;
        len_wr_q     <= '0;
        len_rd_q     <= '0;
        len_count_q  <= '0;
        beat_q       <= '0;
      end else begin
        aw_pending_q <= aw_valid[s] && !aw_ready[s];
        if (aw_offer) begin
          len_queue_q[len_wr_q] <= aw_len[s];
          len_wr_q <= (len_wr_q == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : len_wr_q + 1'b1;
        end
        if (burst_end) begin
          len_rd_q <= (len_rd_q == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : len_rd_q + 1'b1;
        end
        len_count_q <= len_count_q + QUEUE_COUNT_W'(aw_offer) - QUEUE_COUNT_W'(burst_end);
        if (w_fire) begin
          beat_q <= burst_end ? '0 : beat_q + 1'b1;
        end
      end
    end

    // A beat is offered only in a cycle after its burst's AW was first offered, and a burst has exactly
    // awlen plus one beats.
    assert property (@(posedge clk) disable iff (reset) aw_offer |-> len_count_q < QUEUE_COUNT_W'(QUEUE_DEPTH));
    assert property (@(posedge clk) disable iff (reset) w_valid[s] |-> len_count_q != '0);
    assert property (@(posedge clk) disable iff (reset)
        w_fire |-> w_payload[s][0] == (beat_q == len_queue_q[len_rd_q]));

    // beats in bridge order with their data
    logic [  QUEUE_DEPTH-1:0][BEAT_W-1:0] beat_queue_q;
    logic [  QUEUE_PTR_W-1:0]             beat_wr_q;
    logic [  QUEUE_PTR_W-1:0]             beat_rd_q;
    logic [QUEUE_COUNT_W-1:0]             beat_count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_wr_q    <= '0;
        beat_rd_q    <= '0;
        beat_count_q <= '0;
      end else begin
        if (beat_push[s]) begin
          beat_queue_q[beat_wr_q] <= bridge_beat;
          beat_wr_q <= (beat_wr_q == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : beat_wr_q + 1'b1;
        end
        if (w_fire) begin
          beat_rd_q <= (beat_rd_q == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : beat_rd_q + 1'b1;
        end
        beat_count_q <= beat_count_q + QUEUE_COUNT_W'(beat_push[s]) - QUEUE_COUNT_W'(w_fire);
      end
    end

    assert property (@(posedge clk) disable iff (reset) beat_push[s] |-> beat_count_q < QUEUE_COUNT_W'(QUEUE_DEPTH));
    assert property (@(posedge clk) disable iff (reset) w_valid[s] |-> beat_count_q != '0);
    assert property (@(posedge clk) disable iff (reset) w_valid[s] |-> w_payload[s] == beat_queue_q[beat_rd_q]);

    // the fork is idle only with nothing on its way
    assert property (@(posedge clk) disable iff (reset)
        fork_regs_idle |-> !aw_valid[s] && !w_valid[s] && (aw_count_q == '0) && (beat_count_q == '0));

    aw_backpressure :
    cover property (@(posedge clk) disable iff (reset) aw_valid[s] && !aw_ready[s]);
    w_backpressure :
    cover property (@(posedge clk) disable iff (reset) w_valid[s] && !w_ready[s]);
    w_stream :
    cover property (@(posedge clk) disable iff (reset) w_fire [* 8]);
    w_behind_aw_queue :
    cover property (@(posedge clk) disable iff (reset) (len_count_q > QUEUE_COUNT_W'(2)) && w_valid[s]);
  end

  // fabric w register and skid entry
  assert property (@(posedge clk) disable iff (reset) fab_skid_valid_q |-> fab_out_valid_q);

  // link buffer
  assert property (@(posedge clk) disable iff (reset) link_count_q <= LINK_COUNT_W'(MIRROR_LINK_BEATS));
  assert property (@(posedge clk) disable iff (reset) ram_count_q <= link_count_q);
  assert property (@(posedge clk) disable iff (reset)
      ram_wr_en |-> (ram_count_q < LINK_COUNT_W'(MIRROR_LINK_BEATS)) || read_go);
  assert property (@(posedge clk) disable iff (reset) read_go |-> ram_count_q != '0);
  assert property (@(posedge clk) disable iff (reset) !(bypass && read_go));
  assert property (@(posedge clk) disable iff (reset) !(link_skid_valid_q && read_pending_q));
  assert property (@(posedge clk) disable iff (reset) link_skid_valid_q |-> link_out_valid_q);
  assert property (@(posedge clk) disable iff (reset)
      (link_count_q == '0) |-> !link_out_valid_q && !read_pending_q && (ram_count_q == '0));

  link_buffer_full :
  cover property (@(posedge clk) disable iff (reset) link_count_q == LINK_COUNT_W'(MIRROR_LINK_BEATS));
  bridge_held_by_link :
  cover property (@(posedge clk) disable iff (reset)
      bmem_wvalid && !bmem_wready && decision_mirrored && !decision_empty && !fab_skid_valid_q);
  link_buffer_read :
  cover property (@(posedge clk) disable iff (reset) read_go);
  link_bypass :
  cover property (@(posedge clk) disable iff (reset) bypass);
  issue_held_by_link_aw :
  cover property (@(posedge clk) disable iff (reset) !mem_awvalid && link_aw_full);
  w_before_aw :
  cover property (@(posedge clk) disable iff (reset) bmem_wvalid && decision_empty);
  mirrored_then_plain :
  cover property (@(posedge clk) disable iff (reset)
      haz_issue_valid && (haz_issue.kind == KIND_MIRRORED) ##[1:4] haz_issue_valid && (haz_issue.kind != KIND_MIRRORED));
  broken_issue :
  cover property (@(posedge clk) disable iff (reset) haz_issue_valid && (haz_issue.kind == KIND_BROKEN));

endmodule

bind gdv_mirror_fork gdv_mirror_fork_chk #(
    .LINK_AW_DEPTH (LINK_AW_DEPTH),
    .DECISION_DEPTH(DECISION_DEPTH)
) u_chk (.*);
