module gdv_ingress_fault_queue
  import gdv_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           link_served,
    input  logic                           lookup_fault_push,
    input  fault_rec_t                     lookup_fault_rec,
    output logic                           fault_lookup_busy,
    input  logic                           wpath_fault_push,
    input  fault_rec_t                     wpath_fault_rec,
    output fault_rec_t                     ingress_regs_fault_head,
    output logic       [FAULT_COUNT_W-1:0] ingress_regs_fault_count,
    output logic                           ingress_regs_fault_push,
    output logic                           ingress_regs_fault_drop,
    input  logic                           regs_ingress_fault_pop
);

  logic       lookup_valid_q;
  fault_rec_t lookup_rec_q;
  logic       wpath_valid_q;
  fault_rec_t wpath_rec_q;

  logic       capture;
  fault_rec_t capture_rec;
  logic       queue_push;
  logic       queue_pop;
  fault_rec_t queue_head;
  logic       queue_empty;
  logic       queue_full;

  // both sources are registered, the w path one goes first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_valid_q <= 1'b0;
    end else begin
      wpath_valid_q <= wpath_fault_push && link_served;
    end
  end

  always_ff @(posedge clk) begin
    if (wpath_fault_push) begin
      wpath_rec_q <= wpath_fault_rec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else if (!link_served) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_fault_push) begin
      lookup_valid_q <= 1'b1;
    end else if (!wpath_valid_q) begin
      lookup_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_fault_push) begin
      lookup_rec_q <= lookup_fault_rec;
    end
  end

  assign fault_lookup_busy = lookup_valid_q && wpath_valid_q;

  assign capture           = (wpath_valid_q || lookup_valid_q) && link_served;
  assign capture_rec       = wpath_valid_q ? wpath_rec_q : lookup_rec_q;
  assign queue_pop         = regs_ingress_fault_pop && !queue_empty;
  assign queue_push        = capture && (!queue_full || queue_pop);

  // emptied while the link is down
  gdv_fifo #(
      .WIDTH($bits(fault_rec_t)),
      .DEPTH(FAULT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!link_served),
      .push     (queue_push),
      .push_data(capture_rec),
      .pop      (queue_pop),
      .head_data(queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      /* verilator lint_off PINCONNECTEMPTY */  // no almost-full use
      .afull    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (ingress_regs_fault_count)
  );

  assign ingress_regs_fault_head = queue_empty ? '0 : queue_head;
  assign ingress_regs_fault_push = capture;
  assign ingress_regs_fault_drop = capture && !queue_push;

endmodule
