module gdv_drr_chk #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 4,
    parameter int unsigned COST_W = 3,
    localparam int unsigned DEFICIT_W = ((WEIGHT_W > COST_W) ? WEIGHT_W : COST_W) + 2,
    localparam int unsigned COSTS = 1 << COST_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [N-1:0][DEFICIT_W-1:0] deficit_q,
    input logic [N-1:0][DEFICIT_W-1:0] deficit_sum_q,
    input logic [N-1:0][DEFICIT_W-1:0] deficit_limit_q,
    input logic [N-1:0][    COSTS-1:0] pay_now_q,
    input logic [N-1:0][    COSTS-1:0] pay_fill_q
);

  // the stored payment flags are the compares of the stored deficit, sum and limit
  logic [N-1:0][COSTS-1:0] pay_now_expected;
  logic [N-1:0][COSTS-1:0] pay_fill_expected;

  always_comb begin
    for (int h = 0; h < N; h++) begin
      for (int c = 0; c < COSTS; c++) begin
        pay_now_expected[h][c]  = deficit_q[h] >= DEFICIT_W'(c);
        pay_fill_expected[h][c] = (deficit_sum_q[h] >= DEFICIT_W'(c)) && (deficit_limit_q[h] >= DEFICIT_W'(c));
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pay_now_q == pay_now_expected);
  assert property (@(posedge clk) disable iff (!rst_n) pay_fill_q == pay_fill_expected);

endmodule

bind gdv_drr gdv_drr_chk #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W),
    .COST_W  (COST_W)
) u_chk (.*);
