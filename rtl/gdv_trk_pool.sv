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
    input  logic [NUM_HOSTS-1:0]              claim_valid,
    input  logic                              alloc_valid,
    input  logic [   HOST_W-1:0]              alloc_host,
    output logic [  INDEX_W-1:0]              alloc_index,
    input  logic [NUM_HOSTS-1:0]              free_valid,
    input  logic [NUM_HOSTS-1:0][INDEX_W-1:0] free_index,
    output logic [NUM_HOSTS-1:0]              can_alloc
);

  localparam int unsigned SPARE_INIT = NUM - NUM_HOSTS * RESERVE;
  localparam int unsigned NUM_STEPS = 4;
  localparam int unsigned FLAGS_W = 3;

  function automatic logic count_below(input logic [COUNT_W-1:0] count, input int limit);
    return (limit > 0) && (count < COUNT_W'(limit));
  endfunction

  logic [      NUM-1:0][INDEX_W-1:0] list_q;
  logic [  INDEX_W-1:0]              rd_ptr_q;
  logic [  INDEX_W-1:0]              wr_ptr_q;
  logic [NUM_HOSTS-1:0]              push_valid_q;
  logic [NUM_HOSTS-1:0][INDEX_W-1:0] push_index_q;
  logic [NUM_HOSTS-1:0][INDEX_W-1:0] push_ptr_q;
  logic [NUM_HOSTS-1:0][INDEX_W-1:0] free_ptr;
  logic [  INDEX_W-1:0]              wr_ptr_d;
  logic [  COUNT_W-1:0]              push_count;
  logic [  COUNT_W-1:0]              free_count;
  logic [NUM_HOSTS-1:0][COUNT_W-1:0] host_count_q;
  logic [NUM_HOSTS-1:0]              below_cap_q;
  logic [NUM_HOSTS-1:0]              below_reserve_q;
  logic [NUM_HOSTS-1:0]              above_reserve_q;
  logic [NUM_HOSTS-1:0]              spare_give;
  logic [NUM_HOSTS-1:0]              spare_claim_take;
  logic                              spare_take;
  logic [  COUNT_W-1:0]              spare_q;
  logic [  COUNT_W-1:0]              spare_keep;
  logic [  COUNT_W-1:0]              spare_less;
  logic                              shared_q;

  // only the checkers and proofs read free_count_q, because allocation uses spare_q
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  COUNT_W-1:0]              free_count_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // register the frees before the list to keep the retire logic off the list entries. the flags
  // count a free at once, yet the first allocation it allows pops after the entry is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= '0;
    end else begin
      push_valid_q <= free_valid;
    end
  end

  // a free's list slot is worked out when the free is registered, from the write pointer that the
  // pushes of this cycle leave, so no adder sits ahead of the list entry enables.
  always_ff @(posedge clk) begin
    if (free_valid != '0) begin
      push_index_q <= free_index;
      push_ptr_q   <= free_ptr;
    end
  end

  // push slots in host order
  always_comb begin
    push_count = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      push_count = push_count + COUNT_W'(push_valid_q[h]);
    end
    wr_ptr_d   = wr_ptr_q + INDEX_W'(push_count);
    free_count = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      free_ptr[h] = wr_ptr_d + INDEX_W'(free_count);
      free_count  = free_count + COUNT_W'(free_valid[h]);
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
        if (push_valid_q[h] && (push_ptr_q[h] == INDEX_W'(i))) begin
          entry_push = 1'b1;
          entry_data = push_index_q[h];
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
        wr_ptr_q <= wr_ptr_d;
      end
      if (alloc_valid || (free_count != '0)) begin
        free_count_q <= free_count_q + free_count - COUNT_W'(alloc_valid);
      end
    end
  end

  assign alloc_index = list_q[rd_ptr_q];

  // per-host counts and limit flags
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic                              host_alloc;
    logic [NUM_STEPS-1:0][FLAGS_W-1:0] flags_at;
    logic [  FLAGS_W-1:0]              flags_idle;
    logic [  FLAGS_W-1:0]              flags_claim;

    assign host_alloc = alloc_valid && (alloc_host == HOST_W'(h));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_count_q[h] <= '0;
      end else if (host_alloc != free_valid[h]) begin
        host_count_q[h] <= host_alloc ? host_count_q[h] + 1'b1 : host_count_q[h] - 1'b1;
      end
    end

    // the flags count the stage-2 allocation and the grant that follows it. every step the count can
    // take (alloc plus claim minus free, -1 to 2) is compared with host_count_q alone, and the late
    // claim selects last, to keep the grant out of any adder.
    for (genvar k = 0; k < NUM_STEPS; k++) begin : g_step
      assign flags_at[k] = {
        count_below(host_count_q[h], CAP + 1 - k),
        count_below(host_count_q[h], RESERVE + 1 - k),
        !count_below(host_count_q[h], RESERVE + 2 - k)
      };
    end

    always_comb begin
      if (free_valid[h] && !host_alloc) begin
        flags_idle  = flags_at[0];
        flags_claim = flags_at[1];
      end else if (host_alloc && !free_valid[h]) begin
        flags_idle  = flags_at[2];
        flags_claim = flags_at[3];
      end else begin
        flags_idle  = flags_at[1];
        flags_claim = flags_at[2];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        below_cap_q[h]     <= 1'b1;
        below_reserve_q[h] <= 1'b1;
        above_reserve_q[h] <= 1'b0;
      end else begin
        {below_cap_q[h], below_reserve_q[h], above_reserve_q[h]} <= claim_valid[h] ? flags_claim : flags_idle;
      end
    end

    // a claim on this host either cancels its own give or takes from the spare
    assign spare_give[h] = free_valid[h] && above_reserve_q[h];
    assign spare_claim_take[h] = free_valid[h] ? above_reserve_q[h] : !below_reserve_q[h];
  end

  // trackers free beyond every host's unused reserve
  always_comb begin
    spare_keep = spare_q;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      spare_keep = spare_keep + COUNT_W'(spare_give[h]);
    end
  end

  assign spare_less = spare_keep - 1'b1;
  assign spare_take = (claim_valid & spare_claim_take) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_q  <= COUNT_W'(SPARE_INIT);
      shared_q <= (SPARE_INIT != 0);
    end else begin
      spare_q  <= spare_take ? spare_less : spare_keep;
      shared_q <= spare_take ? (spare_less != '0) : (spare_keep != '0);
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_grant
    assign can_alloc[h] = below_cap_q[h] && (below_reserve_q[h] || shared_q);
  end

endmodule
