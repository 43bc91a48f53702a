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

  // behavioural model; read data registered, one cycle after a read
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

endmodule
