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
  localparam int unsigned COSTS = 1 << COST_W;

  logic [N-1:0][DEFICIT_W-1:0] deficit_q;
  logic [N-1:0][DEFICIT_W-1:0] deficit_sum_q;
  logic [N-1:0][DEFICIT_W-1:0] deficit_limit_q;
  logic [N-1:0][ WEIGHT_W-1:0] quantum;
  logic [N-1:0][DEFICIT_W-1:0] limit_next;
  logic [N-1:0][    COSTS-1:0] pay_now_q;
  logic [N-1:0][    COSTS-1:0] pay_fill_q;
  logic [N-1:0][    COSTS-1:0] pay_now_next;
  logic [N-1:0][    COSTS-1:0] pay_fill_next;
  logic [N-1:0][DEFICIT_W-1:0] deficit_fill;
  logic [N-1:0][DEFICIT_W-1:0] paid_now;
  logic [N-1:0][DEFICIT_W-1:0] paid_fill;
  logic [N-1:0][DEFICIT_W-1:0] sum_keep;
  logic [N-1:0][DEFICIT_W-1:0] sum_fill;
  logic [N-1:0][DEFICIT_W-1:0] sum_paid_now;
  logic [N-1:0][DEFICIT_W-1:0] sum_paid_fill;
  logic [N-1:0]                select_keep;
  logic [N-1:0]                select_fill;
  logic [N-1:0]                select_paid_now;
  logic [N-1:0]                select_paid_fill;
  logic [N-1:0][DEFICIT_W-1:0] deficit_next;
  logic [N-1:0][DEFICIT_W-1:0] sum_next;
  logic [N-1:0]                pay_now;
  logic [N-1:0]                pay_fill;
  logic [N-1:0]                send_now;
  logic [N-1:0]                send_fill;
  logic [N-1:0]                grant_now;
  logic [N-1:0]                grant_fill;
  logic [N-1:0]                grant_any;
  logic [N-1:0]                mask_q;
  logic                        refill_round;
  logic                        refill;

  // the limit and the refilled sum are registered, so a weight write takes effect one cycle late.
  // the weights change only on register writes and would otherwise start every arbitration path.
  always_comb begin
    for (int h = 0; h < N; h++) begin
      quantum[h]    = (weight[h] == '0) ? WEIGHT_W'(1) : weight[h];
      limit_next[h] = DEFICIT_W'({quantum[h], 1'b0}) + DEFICIT_W'(DEFICIT_SLACK);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_limit_q <= {N{DEFICIT_W'(2 + DEFICIT_SLACK)}};
    end else begin
      deficit_limit_q <= limit_next;
    end
  end

  // payment checks, with and without a refill. The refilled deficit before the limit is kept in
  // a register of its own, so no adder sits ahead of the limit.
  always_comb begin
    for (int h = 0; h < N; h++) begin
      deficit_fill[h] = (deficit_sum_q[h] > deficit_limit_q[h]) ? deficit_limit_q[h] : deficit_sum_q[h];
      pay_now[h]      = pay_now_q[h][cost[h]];
      pay_fill[h]     = pay_fill_q[h][cost[h]];
      send_now[h]     = ready[h] && pay_now[h];
    end
  end

  // a new round starts when no ready host can pay for its head. Both rounds are arbitrated side
  // by side from the same pointer, so the refill decision only selects the winner.
  assign refill_round = (ready != '0) && (send_now == '0);
  assign refill = advance && refill_round;

  always_comb begin
    for (int h = 0; h < N; h++) begin
      paid_now[h]  = deficit_q[h] - DEFICIT_W'(cost[h]);
      paid_fill[h] = deficit_fill[h] - DEFICIT_W'(cost[h]);
      send_fill[h] = ready[h] && backlog[h] && pay_fill[h];
    end
  end

  // next deficit plus the next quantum, for each way the deficit can move
  always_comb begin
    for (int h = 0; h < N; h++) begin
      sum_keep[h]      = deficit_q[h] + DEFICIT_W'(quantum[h]);
      sum_fill[h]      = deficit_fill[h] + DEFICIT_W'(quantum[h]);
      sum_paid_now[h]  = paid_now[h] + DEFICIT_W'(quantum[h]);
      sum_paid_fill[h] = paid_fill[h] + DEFICIT_W'(quantum[h]);
    end
  end

  // round robin, first requester above the last winner
  function automatic logic [N-1:0] pick_first(input logic [N-1:0] request, input logic [N-1:0] mask);
    logic [N-1:0] request_masked;
    request_masked = request & mask;
    if (request_masked != '0) begin
      return request_masked & ~(request_masked - 1'b1);
    end
    return request & ~(request - 1'b1);
  endfunction

  assign grant_now  = pick_first(send_now, mask_q);
  assign grant_fill = pick_first(send_fill, mask_q);
  assign grant_any  = refill_round ? grant_fill : grant_now;
  assign grant      = advance ? grant_any : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (grant != '0) begin
      mask_q <= ~((grant << 1) - 1'b1);
    end
  end

  // deficits, cleared while the host is idle. The grant and the refill pick a finished value
  // through AND-OR selects, which keeps synthesis from sharing one adder behind them.
  always_comb begin
    for (int h = 0; h < N; h++) begin
      select_paid_fill[h] = backlog[h] && grant[h] && refill_round;
      select_paid_now[h] = backlog[h] && grant[h] && !refill_round;
      select_fill[h] = backlog[h] && !grant[h] && refill;
      select_keep[h] = backlog[h] && !grant[h] && !refill;

      deficit_next[h] = ({DEFICIT_W{select_paid_fill[h]}} & paid_fill[h])
                      | ({DEFICIT_W{select_paid_now[h]}} & paid_now[h])
                      | ({DEFICIT_W{select_fill[h]}} & deficit_fill[h])
                      | ({DEFICIT_W{select_keep[h]}} & deficit_q[h]);

      sum_next[h] = ({DEFICIT_W{!backlog[h]}} & DEFICIT_W'(quantum[h]))
                  | ({DEFICIT_W{select_paid_fill[h]}} & sum_paid_fill[h])
                  | ({DEFICIT_W{select_paid_now[h]}} & sum_paid_now[h])
                  | ({DEFICIT_W{select_fill[h]}} & sum_fill[h])
                  | ({DEFICIT_W{select_keep[h]}} & sum_keep[h]);
    end
  end

  // payment checks for every possible cost, compared one cycle ahead. The head cost then only
  // selects a registered result, which keeps a magnitude compare off the grant.
  always_comb begin
    for (int h = 0; h < N; h++) begin
      for (int c = 0; c < COSTS; c++) begin
        pay_now_next[h][c]  = deficit_next[h] >= DEFICIT_W'(c);
        pay_fill_next[h][c] = (sum_next[h] >= DEFICIT_W'(c)) && (limit_next[h] >= DEFICIT_W'(c));
      end
    end
  end

  // reset checks match a deficit of 0, a sum of 1 and the reset limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q     <= '0;
      deficit_sum_q <= {N{DEFICIT_W'(1)}};
      pay_now_q     <= {N{COSTS'(1)}};
      pay_fill_q    <= {N{COSTS'(3)}};
    end else begin
      deficit_q     <= deficit_next;
      deficit_sum_q <= sum_next;
      pay_now_q     <= pay_now_next;
      pay_fill_q    <= pay_fill_next;
    end
  end

endmodule
