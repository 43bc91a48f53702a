module gdv_sched_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned AFULL_FREE = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head_data,
    output logic               empty,
    output logic               full,
    output logic               afull,
    output logic [COUNT_W-1:0] count
);

  // one body slot more than the body can hold, so the slot under the write pointer is always free
  localparam int unsigned BODY_DEPTH = DEPTH;
  localparam int unsigned PTR_W = (BODY_DEPTH > 1) ? $clog2(BODY_DEPTH) : 1;

  logic [BODY_DEPTH-1:0][WIDTH-1:0] body_q;
  logic [     PTR_W-1:0]            body_wr_ptr_q;
  logic [     PTR_W-1:0]            body_rd_ptr_q;
  logic [   COUNT_W-1:0]            count_q;
  logic                             head_valid_q;
  logic [     WIDTH-1:0]            head_q;
  logic                             head_load;
  logic [     WIDTH-1:0]            body_head;
  logic                             body_empty;
  logic                             body_pop;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(BODY_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // the head sits in its own register, so a pop selects only between the body head and the
  // push data. Every push moves the write pointer, and one that goes straight to the head moves
  // the read pointer past its slot as well. This keeps the pop off the write pointer.
  assign body_empty = (count_q <= COUNT_W'(head_valid_q));
  assign head_load  = !head_valid_q || pop;
  assign body_pop   = head_load && (!body_empty || push);

  // the free slot takes the push data in every cycle, pushed or not, and holds an entry only once
  // the pointer moves. This keeps the late push and pop off the storage write enables.
  always_ff @(posedge clk) begin
    for (int i = 0; i < BODY_DEPTH; i++) begin
      if (body_wr_ptr_q == PTR_W'(i)) begin
        body_q[i] <= push_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_wr_ptr_q <= '0;
      body_rd_ptr_q <= '0;
      count_q       <= '0;
      head_valid_q  <= 1'b0;
    end else if (flush) begin
      body_wr_ptr_q <= '0;
      body_rd_ptr_q <= '0;
      count_q       <= '0;
      head_valid_q  <= 1'b0;
    end else begin
      if (push) begin
        body_wr_ptr_q <= ptr_next(body_wr_ptr_q);
      end
      if (body_pop) begin
        body_rd_ptr_q <= ptr_next(body_rd_ptr_q);
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (head_load) begin
        head_valid_q <= !body_empty || push;
      end
    end
  end

  // head register, the body read kept within its entries
  always_comb begin
    body_head = '0;
    for (int i = 0; i < BODY_DEPTH; i++) begin
      if (body_rd_ptr_q == PTR_W'(i)) begin
        body_head = body_q[i];
      end
    end
  end

  // the head data is free while the queue is empty, which keeps the pop as the only late enable
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= body_empty ? push_data : body_head;
    end
  end

  assign head_data = head_q;
  assign empty     = !head_valid_q;
  assign count     = count_q;
  assign full      = (count_q == COUNT_W'(DEPTH));
  assign afull     = ({1'b0, count_q} + (COUNT_W + 1)'(AFULL_FREE) > (COUNT_W + 1)'(DEPTH));

endmodule
