module gdv_line_table
  import gdv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [LINE_HASH_W-1:0] lookup_index,
    input  logic [ LINE_BANKS-1:0] lookup_banks,
    output logic                   lookup_hit,
    input  logic                   inc_valid,
    input  logic [LINE_HASH_W-1:0] inc_index,
    input  logic [ LINE_BANKS-1:0] inc_banks,
    input  logic                   dec_valid,
    input  logic [LINE_HASH_W-1:0] dec_index,
    input  logic [ LINE_BANKS-1:0] dec_banks
);

  logic [LINE_BANKS-1:0][LINE_COUNTERS-1:0][LINE_COUNT_W-1:0] count_q;
  logic [LINE_BANKS-1:0]                                      bank_hit;
  logic                                                       inc_forward;

  // counters, increment and decrement merge
  for (genvar b = 0; b < LINE_BANKS; b++) begin : g_bank
    for (genvar c = 0; c < LINE_COUNTERS; c++) begin : g_counter
      logic counter_inc;
      logic counter_dec;

      assign counter_inc = inc_valid && inc_banks[b] && (inc_index == LINE_HASH_W'(c));
      assign counter_dec = dec_valid && dec_banks[b] && (dec_index == LINE_HASH_W'(c));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[b][c] <= '0;
        end else if (counter_inc != counter_dec) begin
          count_q[b][c] <= counter_inc ? count_q[b][c] + 1'b1 : count_q[b][c] - 1'b1;
        end
      end
    end

    assign bank_hit[b] = lookup_banks[b] && (count_q[b][lookup_index] != '0);
  end

  // the stage-2 increment lands at the end of this cycle, so a stage-1 lookup must see it now
  assign inc_forward = inc_valid && (inc_index == lookup_index) && ((inc_banks & lookup_banks) != '0);
  assign lookup_hit  = (bank_hit != '0) || inc_forward;

endmodule
