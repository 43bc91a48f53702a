module gdv_sync #(
    parameter int unsigned STAGES      = 2,
    parameter logic        RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic data,
    output logic data_sync
);

  logic [STAGES-1:0] sync_q;

  // the first stage samples an asynchronous input and may go metastable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= {STAGES{RESET_VALUE}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], data};
    end
  end

  assign data_sync = sync_q[STAGES-1];

endmodule
