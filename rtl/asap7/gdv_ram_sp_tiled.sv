module gdv_ram_sp_tiled #(
    parameter  int unsigned WIDTH  = 512,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROW_SLOTS = 1 << ROW_W;

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (wr_en) begin
          mem_q[addr] <= wr_data;
        end else begin
          rd_data <= mem_q[addr];
        end
      end
    end

  end else begin : g_macros
    logic [MACRO_ADDR_W-1:0]                word;
    logic [       ROW_W-1:0]                row;
    logic [       ROW_W-1:0]                rd_row_q;
    logic [   PAD_WIDTH-1:0]                wr_data_padded;
    logic [   ROW_SLOTS-1:0][PAD_WIDTH-1:0] row_rd_data;

    // split the address into macro word and row
    if (ROWS > 1) begin : g_rows
      assign word = addr[MACRO_ADDR_W-1:0];
      assign row  = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign word = MACRO_ADDR_W'(addr);
      assign row  = '0;
    end

    assign wr_data_padded = PAD_WIDTH'(wr_data);

    // row of the read in flight
    always_ff @(posedge clk) begin
      if (en && !wr_en) begin
        rd_row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .rd_out (row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .we_in  (wr_en),
            .ce_in  (en && (row == ROW_W'(r))),
            .addr_in(word),
            .wd_in  (wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // slots past the last row read as zero
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign row_rd_data[r] = '0;
    end

    assign rd_data = WIDTH'(row_rd_data[rd_row_q]);
  end

endmodule
