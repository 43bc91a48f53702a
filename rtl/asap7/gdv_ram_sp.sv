module gdv_ram_sp #(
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

  // the mapping lives one level down so that its testbench can run it beside the behavioural model
  gdv_ram_sp_tiled #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_tiled (
      .clk    (clk),
      .en     (en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

endmodule
