module gdv_epoch_table
  import gdv_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  claim_valid,
    input  logic [   GROUP_W-1:0]                 claim_group,
    input  logic                                  inc_valid,
    input  logic [   GROUP_W-1:0]                 inc_group,
    input  logic                                  close_valid,
    input  logic [   GROUP_W-1:0]                 close_group,
    input  logic                                  dec_valid,
    input  logic [   GROUP_W-1:0]                 dec_group,
    input  logic [   EPOCH_W-1:0]                 dec_epoch,
    input  logic                                  dec_err,
    input  logic [NUM_GROUPS-1:0]                 free,
    output logic [NUM_GROUPS-1:0][   EPOCH_W-1:0] current,
    output logic [NUM_GROUPS-1:0]                 full,
    output logic [NUM_GROUPS-1:0][NUM_EPOCHS-1:0] busy,
    output logic [NUM_GROUPS-1:0][NUM_EPOCHS-1:0] err
);

  localparam int unsigned PENDING_W = $clog2(NUM_EPOCHS + 1);

  logic [NUM_GROUPS-1:0][   EPOCH_W-1:0]                    current_q;
  logic [NUM_GROUPS-1:0][ PENDING_W-1:0]                    pending_q;
  logic [NUM_GROUPS-1:0][ PENDING_W-1:0]                    pending_ahead_q;
  logic [NUM_GROUPS-1:0][NUM_EPOCHS-1:0][EPOCH_COUNT_W-1:0] count_q;
  logic [NUM_GROUPS-1:0][NUM_EPOCHS-1:0]                    busy_q;
  logic [NUM_GROUPS-1:0][NUM_EPOCHS-1:0]                    err_q;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic               group_close;
    logic               group_claim;
    logic [EPOCH_W-1:0] oldest;

    assign group_close = close_valid && (close_group == GROUP_W'(g));
    assign group_claim = claim_valid && (claim_group == GROUP_W'(g));
    assign oldest      = current_q[g] - EPOCH_W'(pending_q[g]);

    // pointer and pending flushes
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        current_q[g] <= '0;
        pending_q[g] <= '0;
      end else begin
        if (group_close) begin
          current_q[g] <= current_q[g] + 1'b1;
        end
        if (group_close != free[g]) begin
          pending_q[g] <= group_close ? pending_q[g] + 1'b1 : pending_q[g] - 1'b1;
        end
      end
    end

    // pending flushes with the close in stage 2 included, so full needs no stage-2 input
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_ahead_q[g] <= '0;
      end else if (group_claim != free[g]) begin
        pending_ahead_q[g] <= group_claim ? pending_ahead_q[g] + 1'b1 : pending_ahead_q[g] - 1'b1;
      end
    end

    assign full[g]    = (pending_ahead_q[g] == PENDING_W'(NUM_EPOCHS));
    assign current[g] = current_q[g];

    for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_epoch
      logic                     epoch_inc;
      logic                     epoch_dec;
      logic [EPOCH_COUNT_W-1:0] count_next;

      assign epoch_inc = inc_valid && (inc_group == GROUP_W'(g)) && (current_q[g] == EPOCH_W'(e));
      assign epoch_dec = dec_valid && (dec_group == GROUP_W'(g)) && (dec_epoch == EPOCH_W'(e));

      always_comb begin
        count_next = count_q[g][e];
        if (epoch_inc && !epoch_dec) begin
          count_next = count_q[g][e] + 1'b1;
        end else if (epoch_dec && !epoch_inc) begin
          count_next = count_q[g][e] - 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[g][e] <= '0;
          busy_q[g][e]  <= 1'b0;
        end else if (epoch_inc || epoch_dec) begin
          count_q[g][e] <= count_next;
          busy_q[g][e]  <= (count_next != '0);
        end
      end

      // error bit, set wins over the free of the oldest epoch
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          err_q[g][e] <= 1'b0;
        end else if (epoch_dec && dec_err) begin
          err_q[g][e] <= 1'b1;
        end else if (free[g] && (oldest == EPOCH_W'(e))) begin
          err_q[g][e] <= 1'b0;
        end
      end
    end
  end

  assign busy = busy_q;
  assign err  = err_q;

endmodule
