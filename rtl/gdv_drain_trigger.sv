module gdv_drain_trigger
  import gdv_drain_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      pwr_fail_n,
    input  logic [DRAIN_FILTER_W-1:0] regs_trigger_filter,
    input  logic                      regs_trigger_pf_enable,
    output logic                      trigger_pf_request,
    output logic                      trigger_regs_warn_sync,
    output logic                      trigger_regs_warn_filtered,
    output logic                      trigger_regs_glitch,
    output logic                      trigger_regs_pf_ignored,
    output logic [DRAIN_GLITCH_W-1:0] trigger_regs_glitch_count
);

  logic                      pwr_fail_sync_n;
  logic                      warn;
  logic [DRAIN_FILTER_W-1:0] filter_last;
  logic                      filter_pass;
  logic                      glitch;
  logic [DRAIN_FILTER_W-1:0] run_q;
  logic                      filtered_q;
  logic                      filtered_rise_q;
  logic [DRAIN_GLITCH_W-1:0] glitch_count_q;

  gdv_sync #(
      .STAGES     (DRAIN_SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .data     (pwr_fail_n),
      .data_sync(pwr_fail_sync_n)
  );

  assign warn        = !pwr_fail_sync_n;

  // filter, zero acts as one
  assign filter_last = (regs_trigger_filter == '0) ? '0 : regs_trigger_filter - 1'b1;
  assign filter_pass = warn && (filtered_q || (run_q >= filter_last));
  assign glitch      = !warn && (run_q != '0) && !filtered_q;

  // cycles of warning before this one, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (!warn) begin
      run_q <= '0;
    end else if (run_q != '1) begin
      run_q <= run_q + 1'b1;
    end
  end

  // once passed, the filtered warning holds until the warning falls, whatever the filter length does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered_q      <= 1'b0;
      filtered_rise_q <= 1'b0;
    end else begin
      filtered_q      <= filter_pass;
      filtered_rise_q <= filter_pass && !filtered_q;
    end
  end

  // glitch counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glitch_count_q <= '0;
    end else if (glitch && (glitch_count_q != '1)) begin
      glitch_count_q <= glitch_count_q + 1'b1;
    end
  end

  assign trigger_pf_request         = filtered_q && regs_trigger_pf_enable;
  assign trigger_regs_warn_sync     = warn;
  assign trigger_regs_warn_filtered = filtered_q;
  assign trigger_regs_glitch        = glitch;
  assign trigger_regs_pf_ignored    = filtered_rise_q && !regs_trigger_pf_enable;
  assign trigger_regs_glitch_count  = glitch_count_q;

endmodule
