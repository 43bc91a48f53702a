module gdv_line_table_chk
  import gdv_pkg::*;
(
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        inc_valid,
    input logic [LINE_HASH_W-1:0]                                      inc_index,
    input logic [ LINE_BANKS-1:0]                                      inc_banks,
    input logic                                                        dec_valid,
    input logic [LINE_HASH_W-1:0]                                      dec_index,
    input logic [ LINE_BANKS-1:0]                                      dec_banks,
    input logic [ LINE_BANKS-1:0][LINE_COUNTERS-1:0][LINE_COUNT_W-1:0] count_q
);

  // each host has its own table, so a counter stops at the host's tracker cap
  localparam int unsigned COUNT_MAX = WR_CAP;

  logic [LINE_BANKS-1:0] bank_to_max;

  // counters never wrap
  for (genvar b = 0; b < LINE_BANKS; b++) begin : g_bank
    logic bank_inc;
    logic bank_dec;
    logic same;

    assign bank_inc = inc_valid && inc_banks[b];
    assign bank_dec = dec_valid && dec_banks[b];
    assign same     = bank_inc && bank_dec && (inc_index == dec_index);

    assign bank_to_max[b] = bank_inc && !same && (count_q[b][inc_index] == LINE_COUNT_W'(COUNT_MAX - 1));

    assert property (@(posedge clk) disable iff (!rst_n)
      bank_inc && !same |-> count_q[b][inc_index] != '1);
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_dec && !same |-> count_q[b][dec_index] != '0);
  end

  line_count_max: cover property (@(posedge clk) disable iff (!rst_n) bank_to_max != '0);

endmodule

bind gdv_line_table gdv_line_table_chk u_chk (.*);
