module gdv_ingress_win_busy
  import gdv_pkg::*;
  import gdv_ingress_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   lookup_busy_inc,
    input  logic [      WIN_W-1:0] lookup_busy_window,
    input  logic                   lookup_busy_two,
    input  logic                   tracker_ingress_win_dec_valid,
    input  logic [      WIN_W-1:0] tracker_ingress_win_dec_window,
    input  logic                   route_ingress_win_dec_valid,
    input  logic [      WIN_W-1:0] route_ingress_win_dec_window,
    output logic [NUM_WINDOWS-1:0] ingress_regs_win_busy
);

  // The increment comes late from the lookup's enable and hit, so it is registered and added a cycle later. The
  // busy bit counts the registered increment too, so it rises in the same cycle as before. A segment never finishes
  // in the cycle after its lookup, so the count cannot go below zero meanwhile.
  logic             inc_q;
  logic [WIN_W-1:0] inc_window_q;
  logic             inc_two_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= 1'b0;
    end else begin
      inc_q <= lookup_busy_inc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_window_q <= '0;
      inc_two_q    <= 1'b0;
    end else if (lookup_busy_inc) begin
      inc_window_q <= lookup_busy_window;
      inc_two_q    <= lookup_busy_two;
    end
  end

  logic [NUM_WINDOWS-1:0][WIN_COUNT_W-1:0] count_q;

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window
    logic                   inc;
    logic                   tracker_dec;
    logic                   route_dec;
    logic [WIN_COUNT_W-1:0] add;
    logic [WIN_COUNT_W-1:0] sub;

    assign inc = inc_q && (inc_window_q == WIN_W'(w));
    assign tracker_dec = tracker_ingress_win_dec_valid && (tracker_ingress_win_dec_window == WIN_W'(w));
    assign route_dec = route_ingress_win_dec_valid && (route_ingress_win_dec_window == WIN_W'(w));
    assign add = inc ? (inc_two_q ? WIN_COUNT_W'(2) : WIN_COUNT_W'(1)) : '0;
    assign sub = WIN_COUNT_W'(tracker_dec) + WIN_COUNT_W'(route_dec);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[w] <= '0;
      end else if (inc || tracker_dec || route_dec) begin
        count_q[w] <= count_q[w] + add - sub;
      end
    end

    assign ingress_regs_win_busy[w] = (count_q[w] != '0) || inc;
  end

endmodule
