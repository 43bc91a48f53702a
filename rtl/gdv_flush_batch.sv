module gdv_flush_batch
  import gdv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   link_up,
    input  logic [ COALESCE_W-1:0] coalesce,
    input  logic                   head_err,
    output logic                   stall,
    input  logic                   join_valid,
    input  logic [FLUSH_TAG_W-1:0] join_tag,
    input  logic [FLUSH_SEQ_W-1:0] join_seq,
    input  logic                   take,
    output logic                   record_valid,
    output logic [FLUSH_TAG_W-1:0] record_tag,
    output logic [FLUSH_SEQ_W-1:0] record_seq,
    output logic                   record_err
);

  typedef struct packed {
    logic [FLUSH_TAG_W-1:0] tag;
    logic [FLUSH_SEQ_W-1:0] seq;
    logic                   err;
  } batch_t;

  logic                    open_q;
  logic                    held_q;
  batch_t                  batch_q;
  logic   [COALESCE_W-1:0] timer_q;
  logic                    record_valid_q;
  batch_t                  record_q;

  logic                    close_old;
  logic                    start_new;
  logic                    open_after;
  batch_t                  batch_after;
  logic                    expired;
  logic                    record_free;
  logic                    close_new;
  logic                    held_d;
  logic                    timer_en;
  logic   [COALESCE_W-1:0] timer_d;

  // hold the ring head while a batch waits past its closing cycle, to avoid
  // merging later flushes into it, and while a status change finds the record held
  assign stall       = held_q || (open_q && (batch_q.err != head_err) && record_valid_q);

  assign close_old   = join_valid && open_q && (batch_q.err != head_err);
  assign start_new   = join_valid && (!open_q || close_old);
  assign open_after  = open_q || join_valid;
  assign batch_after = join_valid ? '{tag: join_tag, seq: join_seq, err: head_err} : batch_q;

  // timer
  assign expired     = start_new ? (coalesce == '0) : (timer_q == '0);
  assign record_free = (!record_valid_q || take) && !close_old;
  assign close_new   = open_after && expired && record_free;
  assign held_d      = open_after && expired && !record_free;

  always_comb begin
    timer_en = 1'b0;
    timer_d  = timer_q;
    if (start_new) begin
      timer_en = 1'b1;
      timer_d  = (coalesce == '0) ? '0 : coalesce - 1'b1;
    end else if (open_q && (timer_q != '0)) begin
      timer_en = 1'b1;
      timer_d  = timer_q - 1'b1;
    end
  end

  // open batch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      held_q  <= 1'b0;
      timer_q <= '0;
    end else if (!link_up) begin
      open_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      open_q <= open_after && !close_new;
      held_q <= held_d;
      if (timer_en) begin
        timer_q <= timer_d;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (join_valid) begin
      batch_q <= batch_after;
    end
  end

  // record waiting for the outbound port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else if (!link_up) begin
      record_valid_q <= 1'b0;
    end else if (close_old || close_new) begin
      record_valid_q <= 1'b1;
    end else if (take) begin
      record_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_old) begin
      record_q <= batch_q;
    end else if (close_new) begin
      record_q <= batch_after;
    end
  end

  assign record_valid = record_valid_q;
  assign record_tag   = record_q.tag;
  assign record_seq   = record_q.seq;
  assign record_err   = record_q.err;

endmodule
