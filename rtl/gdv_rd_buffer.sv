module gdv_rd_buffer
  import gdv_pkg::*;
  import gdv_route_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  arrive_buffer_wr_valid_a1,
    input  logic [BANK_ROW_W-1:0]                                 arrive_buffer_wr_addr_a1,
    input  logic                                                  arrive_buffer_wr_bank_a1,
    input  logic [MEM_DATA_W-1:0]                                 arrive_buffer_wr_data_a1,
    input  logic [AXI_RESP_W-1:0]                                 arrive_buffer_wr_resp_a1,
    input  logic [ NUM_HOSTS-1:0][           1:0]                 return_buffer_rd_req,
    input  logic [ NUM_HOSTS-1:0][           1:0][RBUF_ROW_W-1:0] return_buffer_rd_row,
    output logic [ NUM_HOSTS-1:0][           1:0]                 buffer_return_rd_grant,
    output logic [           1:0][AXI_RESP_W-1:0]                 buffer_return_rd_resp,
    output logic [           1:0][MEM_DATA_W-1:0]                 buffer_return_rd_data
);

  logic [1:0][ BANK_ROWS-1:0][AXI_RESP_W-1:0] row_resp_q;
  logic [1:0]                                 bank_write;
  logic [1:0][ NUM_HOSTS-1:0]                 bank_req;
  logic [1:0][ NUM_HOSTS-1:0]                 bank_grant;
  logic [1:0]                                 bank_read;
  logic [1:0][BANK_ROW_W-1:0]                 bank_read_row;
  logic [1:0][BANK_ROW_W-1:0]                 bank_addr;
  logic [1:0][BANK_ROW_W-1:0]                 read_row_q;

  // row status
  always_ff @(posedge clk) begin
    if (arrive_buffer_wr_valid_a1) begin
      row_resp_q[arrive_buffer_wr_bank_a1][arrive_buffer_wr_addr_a1] <= arrive_buffer_wr_resp_a1;
    end
  end

  // the status is selected from the registered row in the cycle the data comes out, to keep the
  // arbiter off the 256-way select. a granted bank takes no write, so the flops still hold the
  // value they had at the grant.
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (bank_read[b]) begin
        read_row_q[b] <= bank_read_row[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      buffer_return_rd_resp[b] = row_resp_q[b][read_row_q[b]];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_write[b] = arrive_buffer_wr_valid_a1 && (arrive_buffer_wr_bank_a1 == 1'(b));

    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_req
      assign bank_req[b][h] = return_buffer_rd_req[h][b];
    end

    // memory r always writes, and a read that meets it on the bank waits a cycle
    gdv_rr_arb #(
        .N(NUM_HOSTS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (bank_req[b]),
        .advance(!bank_write[b]),
        .grant  (bank_grant[b])
    );

    assign bank_read[b] = !bank_write[b] && (bank_req[b] != '0);

    always_comb begin
      bank_read_row[b] = '0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        bank_read_row[b] |= {BANK_ROW_W{bank_grant[b][h]}} & return_buffer_rd_row[h][b][RBUF_ROW_W-1:1];
      end
    end

    assign bank_addr[b] = bank_write[b] ? arrive_buffer_wr_addr_a1 : bank_read_row[b];

    gdv_ram_sp #(
        .WIDTH(MEM_DATA_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk    (clk),
        .en     (bank_write[b] || bank_read[b]),
        .wr_en  (bank_write[b]),
        .addr   (bank_addr[b]),
        .wr_data(arrive_buffer_wr_data_a1),
        .rd_data(buffer_return_rd_data[b])
    );
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int b = 0; b < 2; b++) begin
        buffer_return_rd_grant[h][b] = bank_grant[b][h] && !bank_write[b];
      end
    end
  end

endmodule
