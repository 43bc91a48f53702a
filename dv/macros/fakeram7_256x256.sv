module fakeram7_256x256 (
    input  logic         clk,
    output logic [255:0] rd_out,
    input  logic         we_in,
    input  logic         ce_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in
);

  logic [255:0] mem[256];

  // the output is undefined after a write cycle and holds while ce_in is low
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
