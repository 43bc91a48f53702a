module gdv_wbuf
  import gdv_pkg::*;
#(
    // segments issued ahead of memory W keep their rows in the host rings. A deeper queue lets a
    // heavy host's ring fill with issued rows, which skews the shares when memory W backs up.
    parameter int unsigned WQ_DEPTH = 4
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic  [ NUM_HOSTS-1:0]                   ingress_sched_row_valid,
    input  wrow_t [ NUM_HOSTS-1:0]                   ingress_sched_row,
    output logic  [ NUM_HOSTS-1:0]                   sched_ingress_row_ready,
    input  logic  [ NUM_HOSTS-1:0][DRR_WEIGHT_W-1:0] regs_sched_weight,
    output logic  [ NUM_HOSTS-1:0]                   wbuf_sched_burst_ready,
    output logic  [ NUM_HOSTS-1:0]                   wbuf_sched_burst_drop,
    output logic                                     wbuf_sched_wq_full,
    input  logic  [ NUM_HOSTS-1:0]                   sched_wbuf_issue_grant,
    input  logic  [ NUM_HOSTS-1:0]                   sched_wbuf_drop_grant,
    input  logic  [ NUM_HOSTS-1:0][   SEG_ROW_W-1:0] sched_wbuf_head_rows,
    input  logic  [ NUM_HOSTS-1:0]                   sched_wbuf_burst_pop,
    output logic                                     mem_wvalid,
    input  logic                                     mem_wready,
    output logic  [MEM_DATA_W-1:0]                   mem_wdata,
    output logic  [MEM_STRB_W-1:0]                   mem_wstrb,
    output logic                                     mem_wlast,
    output logic                                     wbuf_sched_empty
);

  localparam int unsigned RING_PTR_W = $clog2(WBUF_ROWS_PER_HOST);
  localparam int unsigned RING_COUNT_W = RING_PTR_W + 1;
  localparam int unsigned ROW_COUNT_W = SEG_ROW_W + 1;
  localparam int unsigned RAM_W = MEM_DATA_W + MEM_STRB_W;
  localparam int unsigned BURST_COUNT_W = $clog2(WBUF_ROWS_PER_HOST + 1);
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1);

  typedef struct packed {
    logic [HOST_W-1:0]     host;
    logic [RING_PTR_W-1:0] base;
    logic [SEG_ROW_W-1:0]  rows;
  } wq_entry_t;

  typedef struct packed {
    logic [MEM_DATA_W-1:0] data;
    logic [MEM_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  logic                                         active_q;
  logic      [ NUM_HOSTS-1:0]                   row_request;
  logic      [ NUM_HOSTS-1:0]                   row_grant;
  logic      [ NUM_HOSTS-1:0]                   ring_space;
  wrow_t                                        row_write;
  logic      [WBUF_ROW_W-1:0]                   row_write_addr;
  logic                                         ram_wr_en_q;
  logic      [WBUF_ROW_W-1:0]                   ram_wr_addr_q;
  logic      [     RAM_W-1:0]                   ram_wr_data_q;
  logic      [ NUM_HOSTS-1:0][  RING_PTR_W-1:0] ring_wr_ptr_q;
  logic      [ NUM_HOSTS-1:0][  RING_PTR_W-1:0] ring_alloc_ptr_q;
  logic      [ NUM_HOSTS-1:0][RING_COUNT_W-1:0] ring_used_q;
  logic      [ NUM_HOSTS-1:0][RING_COUNT_W-1:0] ring_unread_q;
  logic      [ NUM_HOSTS-1:0][RING_COUNT_W-1:0] ring_dropped_q;
  logic      [ NUM_HOSTS-1:0][RING_COUNT_W-1:0] ring_dropped_next;
  logic      [ NUM_HOSTS-1:0][RING_COUNT_W-1:0] ring_release;
  logic      [ NUM_HOSTS-1:0]                   issue_hit;
  logic      [ NUM_HOSTS-1:0]                   drop_hit;
  logic                                         issue_valid;
  logic      [ NUM_HOSTS-1:0][  RING_PTR_W-1:0] ring_alloc_next;
  logic      [ NUM_HOSTS-1:0]                   read_hit;
  logic      [ NUM_HOSTS-1:0]                   burst_push;
  logic      [ NUM_HOSTS-1:0]                   burst_pop;
  logic      [ NUM_HOSTS-1:0]                   burst_empty;
  logic      [ NUM_HOSTS-1:0]                   burst_drop_flag;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ NUM_HOSTS-1:0]                   burst_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ NUM_HOSTS-1:0][ ROW_COUNT_W-1:0] head_row_count;

  wq_entry_t                                    issue_entry;
  logic                                         issue_valid_q;
  wq_entry_t                                    issue_entry_q;
  logic                                         wq_push;
  wq_entry_t                                    wq_head;
  logic                                         wq_empty;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         wq_full;
  logic                                         wq_afull;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [WQ_COUNT_W-1:0]                   wq_count;
  logic      [WQ_COUNT_W-1:0]                   wq_total;
  logic                                         wq_pop;
  wq_entry_t                                    read_entry;
  logic                                         read_valid_q;
  logic      [    HOST_W-1:0]                   read_host_q;
  logic      [RING_PTR_W-1:0]                   read_ptr_q;
  logic      [ SEG_ROW_W-1:0]                   read_rows_q;
  logic      [ SEG_ROW_W-1:0]                   read_row_q;
  logic                                         read_free;
  logic                                         read_load;
  logic                                         read_go;
  logic                                         read_last;
  logic                                         read_pending_q;
  logic                                         read_pending_last_q;
  logic      [     RAM_W-1:0]                   ram_rd_data;
  logic      [           1:0]                   w_occupancy;
  logic                                         w_pop;
  wbeat_t                                       w_ram_beat;
  wbeat_t                                       w_out_q;
  logic                                         w_out_valid_q;
  wbeat_t                                       w_skid_q;
  logic                                         w_skid_valid_q;

  // ready stays low through reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // write port arbitration
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ring_space[h] = (ring_used_q[h] != RING_COUNT_W'(WBUF_ROWS_PER_HOST));
    end
  end

  assign row_request = ingress_sched_row_valid & ring_space & {NUM_HOSTS{active_q}};

  gdv_wbuf_arb #(
      .N       (NUM_HOSTS),
      .WEIGHT_W(DRR_WEIGHT_W)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(row_request),
      .weight (regs_sched_weight),
      .grant  (row_grant)
  );

  assign sched_ingress_row_ready = row_grant;

  always_comb begin
    row_write      = '0;
    row_write_addr = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      row_write = row_write | (ingress_sched_row[h] & {$bits(wrow_t) {row_grant[h]}});
      row_write_addr = row_write_addr | ({HOST_W'(h), ring_wr_ptr_q[h]} & {WBUF_ROW_W{row_grant[h]}});
    end
  end

  // the row write is registered and lands one cycle after the grant, because the grant fans out
  // to every data pin. A row is read no earlier than two cycles after its burst completes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_en_q <= 1'b0;
    end else begin
      ram_wr_en_q <= (row_grant != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (row_grant != '0) begin
      ram_wr_addr_q <= row_write_addr;
      ram_wr_data_q <= {row_write.data, row_write.strb};
    end
  end

  // issues and drops arrive as one-hot grants, with the row count of every queue head. The
  // per-host sums are formed ahead of the grant, which then only selects them.
  assign issue_hit   = sched_wbuf_issue_grant;
  assign drop_hit    = sched_wbuf_drop_grant;
  assign issue_valid = (issue_hit != '0);

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      head_row_count[h]  = ROW_COUNT_W'(sched_wbuf_head_rows[h]) + 1'b1;
      ring_alloc_next[h] = ring_alloc_ptr_q[h] + RING_PTR_W'(head_row_count[h]);
    end
  end

  // burst and read events per host
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      read_hit[h]   = read_go && (read_host_q == HOST_W'(h));
      burst_push[h] = row_grant[h] && ingress_sched_row[h].burst_last;
      burst_pop[h]  = sched_wbuf_burst_pop[h];
    end
  end

  // dropped rows go back to the ring only once every row issued before them has been read,
  // because the write pointer would otherwise wrap onto rows still waiting for memory W.
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ring_dropped_next[h] = ring_dropped_q[h] + (drop_hit[h] ? RING_COUNT_W'(head_row_count[h]) : '0);
      ring_release[h] = (ring_unread_q[h] == '0) ? ring_dropped_next[h] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_ptr_q    <= '0;
      ring_alloc_ptr_q <= '0;
      ring_used_q      <= '0;
      ring_unread_q    <= '0;
      ring_dropped_q   <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (row_grant[h]) begin
          ring_wr_ptr_q[h] <= ring_wr_ptr_q[h] + 1'b1;
        end
        if (issue_hit[h] || drop_hit[h]) begin
          ring_alloc_ptr_q[h] <= ring_alloc_next[h];
        end
        if (row_grant[h] || read_hit[h] || (ring_release[h] != '0)) begin
          ring_used_q[h] <= ring_used_q[h] + RING_COUNT_W'(row_grant[h]) - RING_COUNT_W'(read_hit[h]) - ring_release[h];
        end
        if (issue_hit[h] || read_hit[h]) begin
          ring_unread_q[h] <= ring_unread_q[h]
                            + (issue_hit[h] ? RING_COUNT_W'(head_row_count[h]) : '0)
                            - RING_COUNT_W'(read_hit[h]);
        end
        if (drop_hit[h] || (ring_release[h] != '0)) begin
          ring_dropped_q[h] <= (ring_release[h] != '0) ? '0 : ring_dropped_next[h];
        end
      end
    end
  end

  // complete bursts per host, with their drop flag
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_burst
    // unused, the ring bounds the entries
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BURST_COUNT_W-1:0] burst_count;
    logic                     burst_afull;
    /* verilator lint_on UNUSEDSIGNAL */

    // registered head, as the drop flag starts the aw arbitration
    gdv_sched_queue #(
        .WIDTH(1),
        .DEPTH(WBUF_ROWS_PER_HOST)
    ) u_burst (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (burst_push[h]),
        .push_data(ingress_sched_row[h].drop),
        .pop      (burst_pop[h]),
        .head_data(burst_drop_flag[h]),
        .empty    (burst_empty[h]),
        .full     (burst_full[h]),
        .afull    (burst_afull),
        .count    (burst_count)
    );
  end

  assign wbuf_sched_burst_ready = ~burst_empty;
  assign wbuf_sched_burst_drop  = burst_drop_flag;

  // w queue in aw order, its head held in the read registers
  always_comb begin
    issue_entry = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (issue_hit[h]) begin
        issue_entry = '{host: HOST_W'(h), base: ring_alloc_ptr_q[h], rows: sched_wbuf_head_rows[h]};
      end
    end
  end

  // the issue enters the w queue a cycle after its grant, which arrives late and would otherwise
  // steer the queue and the read registers. The registered issue counts as queued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      issue_entry_q <= issue_entry;
    end
  end

  assign read_free = !read_valid_q || (read_go && read_last);
  assign read_load = read_free && (!wq_empty || issue_valid_q);
  assign read_entry = wq_empty ? issue_entry_q : wq_head;
  assign wq_pop = read_free && !wq_empty;
  assign wq_push = issue_valid_q && !(read_free && wq_empty);

  gdv_fifo #(
      .WIDTH($bits(wq_entry_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (wq_push),
      .push_data(issue_entry_q),
      .pop      (wq_pop),
      .head_data(wq_head),
      .empty    (wq_empty),
      .full     (wq_full),
      .afull    (wq_afull),
      .count    (wq_count)
  );

  // the segment under read and the registered issue still count
  assign wq_total = wq_count + WQ_COUNT_W'(read_valid_q) + WQ_COUNT_W'(issue_valid_q);
  assign wbuf_sched_wq_full = (wq_total >= WQ_COUNT_W'(WQ_DEPTH));

  // no row held and no beat on its way to memory W
  assign wbuf_sched_empty = (ring_used_q == '0) && wq_empty && !issue_valid_q && !read_valid_q && !read_pending_q &&
      !w_out_valid_q && !w_skid_valid_q;

  // row reads, at most two rows ahead of memory W
  assign w_pop = w_out_valid_q && mem_wready;
  assign w_occupancy = 2'(w_out_valid_q) + 2'(w_skid_valid_q) + 2'(read_pending_q);
  assign read_go = read_valid_q && ((w_occupancy < 2'd2) || ((w_occupancy == 2'd2) && w_pop));
  assign read_last = (read_row_q == read_rows_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q        <= 1'b0;
      read_row_q          <= '0;
      read_pending_q      <= 1'b0;
      read_pending_last_q <= 1'b0;
    end else begin
      if (read_free) begin
        read_valid_q <= read_load;
      end
      if (read_go) begin
        read_row_q          <= read_last ? '0 : read_row_q + 1'b1;
        read_pending_last_q <= read_last;
      end
      read_pending_q <= read_go;
    end
  end

  // read address kept in a register, one row ahead
  always_ff @(posedge clk) begin
    if (read_load) begin
      read_host_q <= read_entry.host;
      read_ptr_q  <= read_entry.base;
      read_rows_q <= read_entry.rows;
    end else if (read_go) begin
      read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  gdv_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(WBUF_ROWS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en_q),
      .wr_addr(ram_wr_addr_q),
      .wr_data(ram_wr_data_q),
      .rd_en  (read_go),
      .rd_addr({read_host_q, read_ptr_q}),
      .rd_data(ram_rd_data)
  );

  assign w_ram_beat = '{
          data: ram_rd_data[RAM_W-1:MEM_STRB_W],
          strb: ram_rd_data[MEM_STRB_W-1:0],
          last: read_pending_last_q
      };

  // output register and skid entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_out_valid_q  <= 1'b0;
      w_skid_valid_q <= 1'b0;
    end else begin
      if (!w_out_valid_q || w_pop) begin
        w_out_valid_q  <= w_skid_valid_q || read_pending_q;
        w_skid_valid_q <= 1'b0;
      end else if (read_pending_q) begin
        w_skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!w_out_valid_q || w_pop) begin
      w_out_q <= w_skid_valid_q ? w_skid_q : w_ram_beat;
    end
    if (read_pending_q && w_out_valid_q && !w_pop) begin
      w_skid_q <= w_ram_beat;
    end
  end

  assign mem_wvalid = w_out_valid_q;
  assign mem_wdata  = w_out_q.data;
  assign mem_wstrb  = w_out_q.strb;
  assign mem_wlast  = w_out_q.last;

endmodule
