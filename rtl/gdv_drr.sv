module gdv_drr #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 4,
    parameter int unsigned COST_W = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [N-1:0]               ready,
    input  logic [N-1:0]               backlog,
    input  logic [N-1:0][  COST_W-1:0] cost,
    input  logic [N-1:0][WEIGHT_W-1:0] weight,
    input  logic                       advance,
    output logic [N-1:0]               grant
);

  localparam int unsigned DEFICIT_W = ((WEIGHT_W > COST_W) ? WEIGHT_W : COST_W) + 2;

  // the limit covers the largest cost at weight 1
  localparam int unsigned DEFICIT_SLACK = (1 << COST_W) - 1;

  logic [N-1:0][DEFICIT_W-1:0] deficit_q;
  logic [N-1:0][DEFICIT_W-1:0] deficit_limit;
  logic [N-1:0][DEFICIT_W-1:0] deficit_sum;
  logic [N-1:0][DEFICIT_W-1:0] deficit_fill;
  logic [N-1:0][DEFICIT_W-1:0] deficit_now;
  logic [N-1:0][ WEIGHT_W-1:0] quantum;
  logic [N-1:0]                send_now;
  logic [N-1:0]                send;
  logic [N-1:0]                grant_rr;
  logic                        refill;

  // quantum and refill limit
  always_comb begin
    for (int h = 0; h < N; h++) begin
      quantum[h]       = (weight[h] == '0) ? WEIGHT_W'(1) : weight[h];
      deficit_limit[h] = DEFICIT_W'({quantum[h], 1'b0}) + DEFICIT_W'(DEFICIT_SLACK);
      deficit_sum[h]   = deficit_q[h] + DEFICIT_W'(quantum[h]);
      deficit_fill[h]  = (deficit_sum[h] > deficit_limit[h]) ? deficit_limit[h] : deficit_sum[h];
      send_now[h]      = ready[h] && (deficit_q[h] >= DEFICIT_W'(cost[h]));
    end
  end

  // a new round starts when no ready host can pay for its head
  assign refill = advance && (ready != '0) && (send_now == '0);

  always_comb begin
    for (int h = 0; h < N; h++) begin
      deficit_now[h] = (refill && backlog[h]) ? deficit_fill[h] : deficit_q[h];
      send[h]        = ready[h] && (deficit_now[h] >= DEFICIT_W'(cost[h]));
    end
  end

  gdv_rr_arb #(
      .N(N)
  ) u_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (send),
      .advance(advance),
      .grant  (grant_rr)
  );

  assign grant = advance ? grant_rr : '0;

  // deficits, cleared while the host is idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
    end else begin
      for (int h = 0; h < N; h++) begin
        if (!backlog[h]) begin
          deficit_q[h] <= '0;
        end else if (refill || grant[h]) begin
          deficit_q[h] <= deficit_now[h] - (grant[h] ? DEFICIT_W'(cost[h]) : '0);
        end
      end
    end
  end

endmodule
