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
  logic [N-1:0][CREDIT_W-1:0] credit_limit_q;
  logic [N-1:0][WEIGHT_W-1:0] quantum_q;
  logic [N-1:0][WEIGHT_W-1:0] quantum;
  logic [N-1:0][CREDIT_W-1:0] credit_fill;
  logic [N-1:0][CREDIT_W-1:0] credit_now;
  logic [N-1:0][  CREDIT_W:0] credit_sum;
  logic [N-1:0]               credit_held;
  logic [N-1:0]               candidate_now;
  logic [N-1:0]               candidate_fill;
  logic [N-1:0]               grant_now;
  logic [N-1:0]               grant_fill;
  logic                       refill;

  // the quantum and limit are registered, so a weight write takes effect one cycle late. The
  // weights change only on register writes and would otherwise start the write port path.
  always_comb begin
    for (int h = 0; h < N; h++) begin
      quantum[h] = (weight[h] == '0) ? WEIGHT_W'(1) : weight[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_q      <= {N{WEIGHT_W'(1)}};
      credit_limit_q <= {N{CREDIT_W'(2)}};
    end else begin
      for (int h = 0; h < N; h++) begin
        quantum_q[h]      <= quantum[h];
        credit_limit_q[h] <= {quantum[h], 1'b0};
      end
    end
  end

  // refill by weight once no requester holds credit
  always_comb begin
    for (int h = 0; h < N; h++) begin
      credit_sum[h] = {1'b0, credit_q[h]} + (CREDIT_W + 1)'(quantum_q[h]);
      credit_fill[h]    = (credit_sum[h] > {1'b0, credit_limit_q[h]}) ? credit_limit_q[h]
                                                                       : credit_sum[h][CREDIT_W-1:0];
      credit_held[h] = request[h] && (credit_q[h] != '0);
      candidate_now[h] = credit_held[h];
      candidate_fill[h] = request[h] && (credit_fill[h] != '0);
    end
  end

  assign refill = (request != '0) && (credit_held == '0);

  // largest credit wins, lower index on a tie, ranked for both outcomes of a refill
  always_comb begin
    for (int h = 0; h < N; h++) begin
      grant_now[h]  = candidate_now[h];
      grant_fill[h] = candidate_fill[h];
      for (int j = 0; j < N; j++) begin
        if (j != h && candidate_now[j]) begin
          if ((credit_q[j] > credit_q[h]) || ((credit_q[j] == credit_q[h]) && (j < h))) begin
            grant_now[h] = 1'b0;
          end
        end
        if (j != h && candidate_fill[j]) begin
          if ((credit_fill[j] > credit_fill[h]) || ((credit_fill[j] == credit_fill[h]) && (j < h))) begin
            grant_fill[h] = 1'b0;
          end
        end
      end
    end
  end

  assign grant = refill ? grant_fill : grant_now;

  always_comb begin
    for (int h = 0; h < N; h++) begin
      credit_now[h] = refill ? credit_fill[h] : credit_q[h];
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
