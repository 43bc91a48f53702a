module gdv_wr_order
  import gdv_pkg::*;
#(
    parameter  int unsigned STATE_W = 32,
    localparam int unsigned INDEX_W = WR_TRK_W,
    localparam int unsigned COUNT_W = $clog2(NUM_WR_TRACKERS + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              alloc_valid,
    input  logic [   HOST_W-1:0]              alloc_host,
    input  logic [  INDEX_W-1:0]              alloc_index,
    input  logic [  STATE_W-1:0]              alloc_state,
    input  logic                              drop_valid,
    input  logic [  INDEX_W-1:0]              drop_index,
    input  logic                              b_valid,
    input  logic [   HOST_W-1:0]              b_host,
    output logic [NUM_HOSTS-1:0]              retire_valid,
    output logic [NUM_HOSTS-1:0]              retire_drop,
    output logic [NUM_HOSTS-1:0][INDEX_W-1:0] retire_index,
    output logic [NUM_HOSTS-1:0][STATE_W-1:0] retire_state,
    output logic [NUM_HOSTS-1:0][COUNT_W-1:0] host_count
);

  logic [NUM_WR_TRACKERS-1:0][INDEX_W-1:0] next_q;
  logic [NUM_WR_TRACKERS-1:0]              mark_q;
  logic [      NUM_HOSTS-1:0][COUNT_W-1:0] count_q;
  logic [      NUM_HOSTS-1:0][INDEX_W-1:0] head_q;
  logic [      NUM_HOSTS-1:0][INDEX_W-1:0] tail_q;
  logic [      NUM_HOSTS-1:0]              head_valid_q;
  logic [      NUM_HOSTS-1:0][STATE_W-1:0] head_state_q;
  logic [      NUM_HOSTS-1:0]              inflight_q;
  logic [      NUM_HOSTS-1:0]              refill_q;
  logic [      NUM_HOSTS-1:0]              head_mark_q;
  logic [      NUM_HOSTS-1:0][INDEX_W-1:0] link_q;

  logic [      NUM_HOSTS-1:0]              head_avail;
  logic [      NUM_HOSTS-1:0]              head_marked;
  logic [      NUM_HOSTS-1:0]              pop;
  logic [      NUM_HOSTS-1:0]              b_fetch;
  logic [      NUM_HOSTS-1:0]              drop_want;
  logic [      NUM_HOSTS-1:0]              drop_grant;
  logic [      NUM_HOSTS-1:0]              drop_fetch;
  logic [        INDEX_W-1:0]              ram_rd_addr;
  logic [        STATE_W-1:0]              ram_rd_data;
  logic [        INDEX_W-1:0]              drop_rd_addr;
  logic [        STATE_W-1:0]              drop_rd_data;
  logic                                    link_valid;
  logic [        INDEX_W-1:0]              link_tail;

  // head read-ahead and retire per host
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic host_alloc;
    logic host_b;
    logic bypass;
    logic [COUNT_W-1:0] remaining;
    logic host_link;

    assign host_alloc = alloc_valid && (alloc_host == HOST_W'(h));
    assign host_b = b_valid && (b_host == HOST_W'(h));

    assign head_avail[h] = head_valid_q[h] || inflight_q[h] || refill_q[h];
    assign head_marked[h] = head_mark_q[h];

    // a drop retires only on its turn at the drop read port, and head_avail stands for a nonzero count
    assign drop_want[h] = head_avail[h] && head_marked[h];
    assign retire_drop[h] = drop_grant[h] && !host_b;
    assign pop[h] = host_b || retire_drop[h];
    assign retire_valid[h] = pop[h];
    assign retire_index[h] = head_q[h];

    always_comb begin
      if (head_valid_q[h]) begin
        retire_state[h] = head_state_q[h];
      end else if (inflight_q[h]) begin
        retire_state[h] = ram_rd_data;
      end else begin
        retire_state[h] = drop_rd_data;
      end
    end

    assign remaining = count_q[h] - COUNT_W'(pop[h]);
    assign bypass = host_alloc && (remaining == '0);

    // every pop that leaves a head reads it in the same cycle, so head state is never stale
    assign b_fetch[h] = host_b && (count_q[h] > COUNT_W'(1));
    assign drop_fetch[h] = retire_drop[h] && (count_q[h] > COUNT_W'(1));
    assign host_link = host_alloc && (remaining != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[h]      <= '0;
        head_q[h]       <= '0;
        tail_q[h]       <= '0;
        head_valid_q[h] <= 1'b0;
        inflight_q[h]   <= 1'b0;
        refill_q[h]     <= 1'b0;
      end else begin
        if (host_alloc != pop[h]) begin
          count_q[h] <= host_alloc ? count_q[h] + 1'b1 : count_q[h] - 1'b1;
        end
        if (bypass) begin
          head_q[h] <= alloc_index;
        end else if (pop[h]) begin
          head_q[h] <= link_q[h];
        end
        if (host_alloc) begin
          tail_q[h] <= alloc_index;
        end
        if (bypass) begin
          head_valid_q[h] <= 1'b1;
        end else if (pop[h]) begin
          head_valid_q[h] <= 1'b0;
        end else if (inflight_q[h] || refill_q[h]) begin
          head_valid_q[h] <= 1'b1;
        end
        inflight_q[h] <= b_fetch[h];
        refill_q[h]   <= drop_fetch[h];
      end
    end

    // link_q mirrors next_q[head_q] whenever the host holds two trackers or more, so a pop reads no list
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_q[h] <= '0;
      end else if (pop[h] && !bypass) begin
        link_q[h] <= (host_link && (count_q[h] == COUNT_W'(2))) ? alloc_index : next_q[link_q[h]];
      end else if (!pop[h] && host_link && (count_q[h] == COUNT_W'(1))) begin
        link_q[h] <= alloc_index;
      end
    end

    // the head's drop mark moves with the head, so retire never reads mark_q through head_q
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_mark_q[h] <= 1'b0;
      end else if (bypass) begin
        head_mark_q[h] <= drop_valid && (drop_index == alloc_index);
      end else if (pop[h]) begin
        head_mark_q[h] <= mark_q[link_q[h]] || (drop_valid && (drop_index == link_q[h]));
      end else if (drop_valid && (drop_index == head_q[h])) begin
        head_mark_q[h] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (bypass) begin
        head_state_q[h] <= alloc_state;
      end else if (!pop[h] && inflight_q[h]) begin
        head_state_q[h] <= ram_rd_data;
      end else if (!pop[h] && refill_q[h]) begin
        head_state_q[h] <= drop_rd_data;
      end
    end
  end

  assign host_count = count_q;

  // list links
  assign link_tail  = tail_q[alloc_host];
  assign link_valid = alloc_valid && ((count_q[alloc_host] - COUNT_W'(pop[alloc_host])) != '0);

  for (genvar i = 0; i < NUM_WR_TRACKERS; i++) begin : g_entry
    logic entry_retire;

    always_comb begin
      entry_retire = 1'b0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (pop[h] && (head_q[h] == INDEX_W'(i))) begin
          entry_retire = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_q[i] <= '0;
      end else if (link_valid && (link_tail == INDEX_W'(i))) begin
        next_q[i] <= alloc_index;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_q[i] <= 1'b0;
      end else if (drop_valid && (drop_index == INDEX_W'(i))) begin
        mark_q[i] <= 1'b1;
      end else if (entry_retire) begin
        mark_q[i] <= 1'b0;
      end
    end
  end

  // b read port, the host taking the b reads its next head
  assign ram_rd_addr = link_q[b_host];

  gdv_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_WR_TRACKERS)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (alloc_valid),
      .wr_addr(alloc_index),
      .wr_data(alloc_state),
      .rd_en  (b_fetch != '0),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // drop read port on a second copy of the state, one drop retire a cycle
  // a b cannot wait, so a port shared with drops would leave a dropping host's head unread
  // for as long as other hosts take b responses
  gdv_rr_arb #(
      .N(NUM_HOSTS)
  ) u_drop_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drop_want),
      .advance(retire_drop != '0),
      .grant  (drop_grant)
  );

  always_comb begin
    drop_rd_addr = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      drop_rd_addr = drop_rd_addr | (link_q[h] & {INDEX_W{drop_grant[h]}});
    end
  end

  gdv_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_WR_TRACKERS)
  ) u_drop_ram (
      .clk    (clk),
      .wr_en  (alloc_valid),
      .wr_addr(alloc_index),
      .wr_data(alloc_state),
      .rd_en  (drop_fetch != '0),
      .rd_addr(drop_rd_addr),
      .rd_data(drop_rd_data)
  );

endmodule
