module gdv_held_reads
  import gdv_pkg::*;
  import gdv_tracker_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      claim,
    input  logic                      push,
    input  held_read_t                push_data,
    input  logic                      pop,
    input  logic       [WR_SEQ_W-1:0] retire_seq,
    input  logic                      retire,
    output held_read_t                head,
    output logic                      head_ready,
    output logic                      block
);

  localparam int unsigned PTR_W = $clog2(HELD_READ_DEPTH);
  localparam int unsigned COUNT_W = $clog2(HELD_READ_DEPTH + 1);

  held_read_t [HELD_READ_DEPTH-1:0] entry_q;
  logic       [HELD_READ_DEPTH-1:0] valid_q;
  logic       [HELD_READ_DEPTH-1:0] reached_q;
  logic       [       WR_SEQ_W-1:0] retire_seq_step;
  logic                             push_reached;
  logic       [        COUNT_W-1:0] count_claim;
  logic       [        COUNT_W-1:0] count_idle;
  logic       [          PTR_W-1:0] wr_ptr_q;
  logic       [          PTR_W-1:0] rd_ptr_q;
  logic       [        COUNT_W-1:0] count_ahead_q;

  // reached_q is compared against the next retire sequence, so head_ready comes from flops. a barrier
  // stays reached once seen, because the wrap-safe compare holds only for half the range.
  assign retire_seq_step = retire_seq + 1'b1;
  assign push_reached = retire ? seq_reached(
      retire_seq_step, push_data.barrier
  ) : seq_reached(
      retire_seq, push_data.barrier
  );

  for (genvar i = 0; i < HELD_READ_DEPTH; i++) begin : g_entry
    logic entry_push;
    logic entry_pop;
    logic entry_reached;

    assign entry_push = push && (wr_ptr_q == PTR_W'(i));
    assign entry_pop = pop && (rd_ptr_q == PTR_W'(i));
    assign entry_reached = retire ? seq_reached(
        retire_seq_step, entry_q[i].barrier
    ) : seq_reached(
        retire_seq, entry_q[i].barrier
    );

    always_ff @(posedge clk) begin
      if (entry_push) begin
        entry_q[i] <= push_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[i]   <= 1'b0;
        reached_q[i] <= 1'b0;
      end else if (entry_push) begin
        valid_q[i]   <= 1'b1;
        reached_q[i] <= push_reached;
      end else if (entry_pop) begin
        valid_q[i]   <= 1'b0;
        reached_q[i] <= 1'b0;
      end else if (valid_q[i]) begin
        reached_q[i] <= reached_q[i] || entry_reached;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      count_ahead_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (claim || pop) begin
        count_ahead_q <= claim ? count_claim : count_idle;
      end
    end
  end

  // the claim comes after the line lookup, so it selects last
  assign count_claim = pop ? count_ahead_q : count_ahead_q + 1'b1;
  assign count_idle  = pop ? count_ahead_q - 1'b1 : count_ahead_q;

  assign head        = entry_q[rd_ptr_q];
  assign head_ready  = valid_q[rd_ptr_q] && reached_q[rd_ptr_q];

  // the count includes the push in stage 2, so block needs no stage-2 input
  assign block       = count_ahead_q >= COUNT_W'(HELD_READ_DEPTH);

endmodule
