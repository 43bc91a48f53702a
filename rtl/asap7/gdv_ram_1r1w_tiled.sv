module gdv_ram_1r1w_tiled #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROW_SLOTS = 1 << ROW_W;

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end

  end else begin : g_macros
    logic [MACRO_ADDR_W-1:0]                wr_word;
    logic [MACRO_ADDR_W-1:0]                rd_word;
    logic [       ROW_W-1:0]                wr_row;
    logic [       ROW_W-1:0]                rd_row;
    logic [       ROW_W-1:0]                rd_row_q;
    logic [   PAD_WIDTH-1:0]                wr_data_padded;
    logic [   ROW_SLOTS-1:0][PAD_WIDTH-1:0] row_rd_data;

    // split the address into macro word and row
    if (ROWS > 1) begin : g_rows
      assign wr_word = wr_addr[MACRO_ADDR_W-1:0];
      assign rd_word = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign wr_word = MACRO_ADDR_W'(wr_addr);
      assign rd_word = MACRO_ADDR_W'(rd_addr);
      assign wr_row  = '0;
      assign rd_row  = '0;
    end

    assign wr_data_padded = PAD_WIDTH'(wr_data);

    // row of the read in flight
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_en && (wr_row == ROW_W'(r))),
              .ren_in   (rd_en && (rd_row == ROW_W'(r))),
              .raddr_in (rd_word),
              .waddr_in (wr_word),
              .wdata_in (wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_en && (wr_row == ROW_W'(r))),
              .ren_in   (rd_en && (rd_row == ROW_W'(r))),
              .raddr_in (rd_word),
              .waddr_in (wr_word),
              .wdata_in (wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    // slots past the last row read as zero
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign row_rd_data[r] = '0;
    end

    assign rd_data = WIDTH'(row_rd_data[rd_row_q]);
  end

endmodule
