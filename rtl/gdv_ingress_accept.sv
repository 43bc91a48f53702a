module gdv_ingress_accept
  import gdv_pkg::*;
  import gdv_ingress_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        link_served,
    input  logic                        drain_ingress_quiesce,
    input  logic                        hin_awvalid,
    output logic                        hin_awready,
    input  logic      [  HOST_ID_W-1:0] hin_awid,
    input  logic      [HOST_ADDR_W-1:0] hin_awaddr,
    input  logic      [  AXI_LEN_W-1:0] hin_awlen,
    input  logic      [ AXI_SIZE_W-1:0] hin_awsize,
    input  logic      [AXI_BURST_W-1:0] hin_awburst,
    input  logic      [HOST_USER_W-1:0] hin_awuser,
    input  logic                        hin_arvalid,
    output logic                        hin_arready,
    input  logic      [  HOST_ID_W-1:0] hin_arid,
    input  logic      [HOST_ADDR_W-1:0] hin_araddr,
    input  logic      [  AXI_LEN_W-1:0] hin_arlen,
    input  logic      [ AXI_SIZE_W-1:0] hin_arsize,
    input  logic      [AXI_BURST_W-1:0] hin_arburst,
    input  logic      [HOST_USER_W-1:0] hin_aruser,
    input  logic                        route_ingress_rd_credit,
    input  logic      [NUM_WINDOWS-1:0] win_enabled,
    output logic                        accept_lookup_valid,
    output host_req_t                   accept_lookup_req,
    output logic                        accept_lookup_down,
    output logic                        accept_lookup_stale,
    output logic      [NUM_WINDOWS-1:0] accept_lookup_mask,
    input  logic                        lookup_accept_ready
);

  logic                        open_q;
  logic                        aw_valid_q;
  host_req_t                   aw_req_q;
  logic                        aw_down_q;
  logic                        aw_stale_q;
  logic      [NUM_WINDOWS-1:0] aw_mask_q;
  logic                        ar_valid_q;
  host_req_t                   ar_req_q;
  logic                        ar_down_q;
  logic                        ar_stale_q;
  logic      [NUM_WINDOWS-1:0] ar_mask_q;
  logic                        ar_older_q;
  logic      [RD_CREDIT_W-1:0] rd_credit_q;

  logic                        pick_aw;
  logic                        pick_ar;
  logic                        aw_take;
  logic                        ar_take;
  logic                        aw_fire;
  logic                        ar_fire;
  logic                        aw_keep;
  logic                        ar_keep;
  host_req_t                   aw_req_in;
  host_req_t                   ar_req_in;

  // ready outputs stay low until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (!open_q) begin
      open_q <= 1'b1;
    end
  end

  // older of the two held requests goes first, AW on a tie
  assign pick_aw             = aw_valid_q && (!ar_valid_q || !ar_older_q);
  assign pick_ar             = ar_valid_q && !pick_aw;
  assign aw_take             = pick_aw && lookup_accept_ready;
  assign ar_take             = pick_ar && lookup_accept_ready;

  assign accept_lookup_valid = aw_valid_q || ar_valid_q;
  assign accept_lookup_req   = pick_aw ? aw_req_q : ar_req_q;
  assign accept_lookup_down  = pick_aw ? aw_down_q : ar_down_q;

  // a link-down since the handshake, or now
  assign accept_lookup_stale = (pick_aw ? aw_stale_q : ar_stale_q) || !link_served;

  // windows enabled in every cycle the request has waited here
  assign accept_lookup_mask  = pick_aw ? aw_mask_q : ar_mask_q;

  // closed during a quiesce, on a down link as well
  assign hin_awready         = open_q && !drain_ingress_quiesce && (!aw_valid_q || aw_take);
  assign hin_arready         = open_q && !drain_ingress_quiesce && (rd_credit_q != '0) && (!ar_valid_q || ar_take);
  assign aw_fire             = hin_awvalid && hin_awready;
  assign ar_fire             = hin_arvalid && hin_arready;
  assign aw_keep             = aw_valid_q && !aw_take;
  assign ar_keep             = ar_valid_q && !ar_take;

  always_comb begin
    aw_req_in       = '0;
    aw_req_in.write = 1'b1;
    aw_req_in.id    = hin_awid;
    aw_req_in.addr  = hin_awaddr;
    aw_req_in.len   = hin_awlen;
    aw_req_in.size  = hin_awsize;
    aw_req_in.burst = hin_awburst;
    aw_req_in.user  = hin_awuser;
  end

  always_comb begin
    ar_req_in       = '0;
    ar_req_in.write = 1'b0;
    ar_req_in.id    = hin_arid;
    ar_req_in.addr  = hin_araddr;
    ar_req_in.len   = hin_arlen;
    ar_req_in.size  = hin_arsize;
    ar_req_in.burst = hin_arburst;
    ar_req_in.user  = hin_aruser;
  end

  // held AW, down only for a handshake during a link-down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_down_q  <= 1'b0;
      aw_stale_q <= 1'b0;
      aw_mask_q  <= '0;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b1;
      aw_down_q  <= !link_served;
      aw_stale_q <= 1'b0;
      aw_mask_q  <= '1;
    end else begin
      aw_valid_q <= aw_keep;
      aw_stale_q <= aw_stale_q || !link_served;
      aw_mask_q  <= aw_mask_q & win_enabled;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_req_q <= aw_req_in;
    end
  end

  // held AR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_down_q  <= 1'b0;
      ar_stale_q <= 1'b0;
      ar_mask_q  <= '0;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b1;
      ar_down_q  <= !link_served;
      ar_stale_q <= 1'b0;
      ar_mask_q  <= '1;
    end else begin
      ar_valid_q <= ar_keep;
      ar_stale_q <= ar_stale_q || !link_served;
      ar_mask_q  <= ar_mask_q & win_enabled;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      ar_req_q <= ar_req_in;
    end
  end

  // acceptance order between the held AW and AR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_older_q <= 1'b0;
    end else if (aw_fire || ar_fire) begin
      ar_older_q <= ar_keep && aw_fire;
    end
  end

  // read slot credits, taken at AR acceptance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_credit_q <= RD_CREDIT_W'(RD_SLOTS);
    end else if (ar_fire != route_ingress_rd_credit) begin
      rd_credit_q <= ar_fire ? rd_credit_q - 1'b1 : rd_credit_q + 1'b1;
    end
  end

endmodule
