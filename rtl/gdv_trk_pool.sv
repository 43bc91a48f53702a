module gdv_trk_pool
  import gdv_pkg::*;
#(
    parameter int unsigned NUM = 256,
    parameter int unsigned RESERVE = 16,
    parameter int unsigned CAP = 128,
    localparam int unsigned INDEX_W = $clog2(NUM),
    localparam int unsigned COUNT_W = $clog2(NUM + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              alloc_valid,
    input  logic [   HOST_W-1:0]              alloc_host,
    output logic [  INDEX_W-1:0]              alloc_index,
    input  logic [NUM_HOSTS-1:0]              free_valid,
    input  logic [NUM_HOSTS-1:0][INDEX_W-1:0] free_index,
    output logic [NUM_HOSTS-1:0]              can_alloc
);

  logic [      NUM-1:0][INDEX_W-1:0] list_q;
  logic [  INDEX_W-1:0]              rd_ptr_q;
  logic [  INDEX_W-1:0]              wr_ptr_q;
  logic [  COUNT_W-1:0]              free_count_q;
  logic [NUM_HOSTS-1:0][COUNT_W-1:0] host_count_q;
  logic [NUM_HOSTS-1:0][INDEX_W-1:0] push_ptr;
  logic [  COUNT_W-1:0]              push_count;

  // push slots in host order
  always_comb begin
    push_count = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      push_ptr[h] = wr_ptr_q + INDEX_W'(push_count);
      push_count  = push_count + COUNT_W'(free_valid[h]);
    end
  end

  // free list, every index present after reset
  for (genvar i = 0; i < NUM; i++) begin : g_entry
    logic               entry_push;
    logic [INDEX_W-1:0] entry_data;

    always_comb begin
      entry_push = 1'b0;
      entry_data = '0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (free_valid[h] && (push_ptr[h] == INDEX_W'(i))) begin
          entry_push = 1'b1;
          entry_data = free_index[h];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_q[i] <= INDEX_W'(i);
      end else if (entry_push) begin
        list_q[i] <= entry_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      free_count_q <= COUNT_W'(NUM);
    end else begin
      if (alloc_valid) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push_count != '0) begin
        wr_ptr_q <= wr_ptr_q + INDEX_W'(push_count);
      end
      if (alloc_valid || (push_count != '0)) begin
        free_count_q <= free_count_q + push_count - COUNT_W'(alloc_valid);
      end
    end
  end

  assign alloc_index = list_q[rd_ptr_q];

  // per-host counts
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic host_alloc;

    assign host_alloc = alloc_valid && (alloc_host == HOST_W'(h));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_count_q[h] <= '0;
      end else if (host_alloc != free_valid[h]) begin
        host_count_q[h] <= host_alloc ? host_count_q[h] + 1'b1 : host_count_q[h] - 1'b1;
      end
    end
  end

  // reserve and cap, with the stage-2 allocation counted as done
  always_comb begin
    logic [NUM_HOSTS-1:0][COUNT_W-1:0] count_ahead;
    logic [  COUNT_W-1:0]              free_ahead;
    logic [  COUNT_W-1:0]              reserved;

    free_ahead = free_count_q - COUNT_W'(alloc_valid);
    reserved   = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      count_ahead[h] = host_count_q[h] + COUNT_W'(alloc_valid && (alloc_host == HOST_W'(h)));
      if (count_ahead[h] < COUNT_W'(RESERVE)) begin
        reserved = reserved + COUNT_W'(RESERVE) - count_ahead[h];
      end
    end
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      can_alloc[h] = (count_ahead[h] < COUNT_W'(CAP))
                  && ((count_ahead[h] < COUNT_W'(RESERVE)) || (free_ahead > reserved));
    end
  end

endmodule
