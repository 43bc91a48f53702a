module gdv_flush_mark
  import gdv_pkg::*;
#(
    parameter  int unsigned DEPTH   = 7,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  link_up,
    input  logic                  mark,
    input  logic [   GROUP_W-1:0] mark_group,
    input  logic [NUM_GROUPS-1:0] err_set,
    input  logic [NUM_GROUPS-1:0] take,
    output logic [NUM_GROUPS-1:0] take_err
);

  // An error reaches every clear of its group already marked, so within a group the marked clears
  // that saw an error are always the oldest ones. Two counts per group therefore hold all the bits.
  logic [NUM_GROUPS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_GROUPS-1:0][COUNT_W-1:0] hit_q;
  logic                               link_q;

  // The drop follows the link a cycle late, so that host_link_up, already the start of the record
  // register's path, takes one more load only. No clear is recorded and no mark arrives in the cycle
  // after a fall, because ops still on their way then are stale, so nothing is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= 1'b0;
    end else begin
      link_q <= link_up;
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic               arrive;
    logic               leave;
    logic [COUNT_W-1:0] count_d;
    logic [COUNT_W-1:0] hit_left;

    assign arrive   = mark && (mark_group == GROUP_W'(g));
    assign leave    = take[g] && (count_q[g] != '0);
    assign count_d  = count_q[g] + COUNT_W'(arrive) - COUNT_W'(leave);
    assign hit_left = hit_q[g] - COUNT_W'(leave && (hit_q[g] != '0));

    // an error in the cycle of a mark reaches that clear too
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[g] <= '0;
        hit_q[g]   <= '0;
      end else if (!link_q) begin
        count_q[g] <= '0;
        hit_q[g]   <= '0;
      end else begin
        count_q[g] <= count_d;
        hit_q[g]   <= err_set[g] ? count_d : hit_left;
      end
    end

    assign take_err[g] = (hit_q[g] != '0);
  end

endmodule
