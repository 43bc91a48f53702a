module gdv_wbuf_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [N-1:0]               request,
    input  logic [N-1:0][WEIGHT_W-1:0] weight,
    output logic [N-1:0]               grant
);

  localparam int unsigned CREDIT_W = WEIGHT_W + 1;

  logic [N-1:0][CREDIT_W-1:0] credit_q;
  logic [N-1:0][CREDIT_W-1:0] credit_limit;
  logic [N-1:0][CREDIT_W-1:0] credit_fill;
  logic [N-1:0][CREDIT_W-1:0] credit_now;
  logic [N-1:0][  CREDIT_W:0] credit_sum;
  logic [N-1:0][WEIGHT_W-1:0] quantum;
  logic [N-1:0]               credit_held;
  logic [N-1:0]               candidate;
  logic                       refill;

  // refill by weight once no requester holds credit
  always_comb begin
    for (int h = 0; h < N; h++) begin
      quantum[h] = (weight[h] == '0) ? WEIGHT_W'(1) : weight[h];
      credit_limit[h] = {quantum[h], 1'b0};
      credit_sum[h] = {1'b0, credit_q[h]} + (CREDIT_W + 1)'(quantum[h]);
      credit_fill[h]  = (credit_sum[h] > {1'b0, credit_limit[h]}) ? credit_limit[h]
                                                                   : credit_sum[h][CREDIT_W-1:0];
      credit_held[h] = request[h] && (credit_q[h] != '0);
    end
  end

  assign refill = (request != '0) && (credit_held == '0);

  always_comb begin
    for (int h = 0; h < N; h++) begin
      credit_now[h] = refill ? credit_fill[h] : credit_q[h];
      candidate[h]  = request[h] && (credit_now[h] != '0);
    end
  end

  // largest credit wins, lower index on a tie
  always_comb begin
    for (int h = 0; h < N; h++) begin
      grant[h] = candidate[h];
      for (int j = 0; j < N; j++) begin
        if (j != h && candidate[j]) begin
          if ((credit_now[j] > credit_now[h]) || ((credit_now[j] == credit_now[h]) && (j < h))) begin
            grant[h] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      for (int h = 0; h < N; h++) begin
        if (refill || grant[h]) begin
          credit_q[h] <= credit_now[h] - CREDIT_W'(grant[h]);
        end
      end
    end
  end

endmodule
