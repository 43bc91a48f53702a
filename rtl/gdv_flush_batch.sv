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

  logic                    err_change;
  logic                    record_room;
  logic                    timer_zero;
  logic   [COALESCE_W-1:0] timer_load;
  logic   [COALESCE_W-1:0] timer_idle;
  logic                    idle_expired;
  logic                    idle_close;
  logic                    join_start;
  logic                    join_expired;
  logic                    join_close;
  logic                    join_held;
  logic                    join_record;
  logic   [COALESCE_W-1:0] timer_join;
  logic                    open_d;
  logic                    held_d;
  logic                    record_set;
  logic   [COALESCE_W-1:0] timer_d;
  batch_t                  join_batch;
  batch_t                  record_d;

  assign err_change = open_q && (batch_q.err != head_err);

  // hold the ring head while a batch waits past its closing cycle, to avoid
  // merging later flushes into it, and while a status change finds the record held
  assign stall = held_q || (err_change && record_valid_q);

  assign record_room = !record_valid_q || take;
  assign timer_zero = (timer_q == '0);
  assign timer_load = (coalesce == '0) ? '0 : coalesce - 1'b1;
  assign timer_idle = (open_q && !timer_zero) ? timer_q - 1'b1 : timer_q;
  assign join_batch = '{tag: join_tag, seq: join_seq, err: head_err};

  // both outcomes are formed ahead of the join, which arrives late from the ring head and only
  // selects between them.
  assign idle_expired = open_q && timer_zero;
  assign idle_close = idle_expired && record_room;

  assign join_start = !open_q || err_change;
  assign join_expired = join_start ? (coalesce == '0) : timer_zero;
  assign join_close = join_expired && record_room && !err_change;
  assign join_held = join_expired && !(record_room && !err_change);
  assign join_record = err_change || join_close;
  assign timer_join = join_start ? timer_load : timer_idle;

  assign open_d = join_valid ? !join_close : (open_q && !idle_close);
  assign held_d = join_valid ? join_held : (idle_expired && !record_room);
  assign record_set = join_valid ? join_record : idle_close;
  assign timer_d = join_valid ? timer_join : timer_idle;
  assign record_d = (join_valid && !err_change) ? join_batch : batch_q;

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
      open_q  <= open_d;
      held_q  <= held_d;
      timer_q <= timer_d;
    end
  end

  always_ff @(posedge clk) begin
    if (join_valid) begin
      batch_q <= join_batch;
    end
  end

  // record waiting for the outbound port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else if (!link_up) begin
      record_valid_q <= 1'b0;
    end else if (record_set) begin
      record_valid_q <= 1'b1;
    end else if (take) begin
      record_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_set) begin
      record_q <= record_d;
    end
  end

  assign record_valid = record_valid_q;
  assign record_tag   = record_q.tag;
  assign record_seq   = record_q.seq;
  assign record_err   = record_q.err;

endmodule
