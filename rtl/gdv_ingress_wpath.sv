module gdv_ingress_wpath
  import gdv_pkg::*;
  import gdv_ingress_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           link_served,
    input  logic                           lookup_wpath_beat_push,
    input  wbeat_entry_t                   lookup_wpath_beat_entry,
    output logic                           wpath_lookup_beat_full,
    input  logic                           lookup_wpath_row_push,
    input  wrow_entry_t                    lookup_wpath_row_entry,
    output logic                           wpath_lookup_row_full,
    input  logic                           hin_wvalid,
    output logic                           hin_wready,
    input  logic         [HOST_DATA_W-1:0] hin_wdata,
    input  logic         [HOST_STRB_W-1:0] hin_wstrb,
    output logic                           hin_bvalid,
    input  logic                           hin_bready,
    output logic         [  HOST_ID_W-1:0] hin_bid,
    output logic         [ AXI_RESP_W-1:0] hin_bresp,
    output logic                           ingress_sched_row_valid,
    output wrow_t                          ingress_sched_row,
    input  logic                           sched_ingress_row_ready,
    output logic                           wpath_stream_fill,
    output reg_fill_t                      wpath_stream_fill_data,
    output logic                           wpath_fault_push,
    output fault_rec_t                     wpath_fault_rec,
    output logic                           wpath_clear,
    output logic         [    GROUP_W-1:0] wpath_clear_group,
    output logic                           wpath_drain_idle
);

  localparam int unsigned WBEAT_COUNT_W = $clog2(WBEAT_DEPTH + 1);
  localparam int unsigned WROW_COUNT_W = $clog2(WROW_DEPTH + 1);
  localparam int unsigned WORD_STRB_W = REG_DATA_W / 8;
  localparam logic [BEAT_POS_W-1:0] BLOCK_END_POS = BEAT_POS_W'((1 << LANE_W) - 1);

  typedef struct packed {
    logic [HOST_ID_W-1:0] id;
    axi_resp_e            resp;
  } bresp_t;

  wbeat_entry_t                     beat_head;
  logic                             beat_empty;
  logic                             beat_full;
  logic         [WBEAT_COUNT_W-1:0] beat_count;
  wrow_entry_t                      row_head;
  logic                             row_empty;
  logic                             row_full;
  logic         [ WROW_COUNT_W-1:0] row_count;
  bresp_t                           b_push_data;
  bresp_t                           b_head;
  logic                             b_empty;
  logic                             b_full;

  logic         [    AXI_LEN_W-1:0] beat_index_q;
  logic         [WBEAT_COUNT_W-1:0] cut_left_q;
  logic         [   SEG_BEAT_W-1:0] row_index_q;
  logic         [ WROW_COUNT_W-1:0] pad_left_q;
  logic         [  HOST_DATA_W-1:0] low_data_q;
  logic         [  HOST_STRB_W-1:0] low_strb_q;
  logic                             row_out_empty;
  logic                             row_out_full;

  logic                             beat_last;
  logic                             cut;
  logic                             drop_beat;
  logic                             mem_beat;
  logic                             reg_beat;
  logic                             pad_mode;
  logic         [   BEAT_POS_W-1:0] pos;
  logic                             row_last;
  logic                             row_close;
  logic                             row_out_free;
  logic                             take_ok;
  logic                             w_fire;
  logic                             beat_pop;
  logic                             place;
  logic                             pad_emit;
  logic         [   SEG_BEAT_W-1:0] pad_end_index;
  logic                             pad_last;
  logic         [   BEAT_POS_W-1:0] pad_end_pos;
  logic                             row_emit;
  logic                             row_pop;
  wrow_t                            row_next;
  logic         [       LANE_W-1:0] lane;
  logic         [   REG_DATA_W-1:0] lane_data;
  logic         [  WORD_STRB_W-1:0] lane_strb;
  logic                             reg_dead;

  gdv_fifo #(
      .WIDTH($bits(wbeat_entry_t)),
      .DEPTH(WBEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (lookup_wpath_beat_push),
      .push_data(lookup_wpath_beat_entry),
      .pop      (beat_pop),
      .head_data(beat_head),
      .empty    (beat_empty),
      .full     (beat_full),
      /* verilator lint_off PINCONNECTEMPTY */  // no almost-full use
      .afull    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (beat_count)
  );

  gdv_fifo #(
      .WIDTH($bits(wrow_entry_t)),
      .DEPTH(WROW_DEPTH)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (lookup_wpath_row_push),
      .push_data(lookup_wpath_row_entry),
      .pop      (row_pop),
      .head_data(row_head),
      .empty    (row_empty),
      .full     (row_full),
      /* verilator lint_off PINCONNECTEMPTY */  // no almost-full use
      .afull    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (row_count)
  );

  gdv_fifo #(
      .WIDTH($bits(bresp_t)),
      .DEPTH(BRESP_DEPTH)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (beat_pop),
      .push_data(b_push_data),
      .pop      (hin_bvalid && hin_bready),
      .head_data(b_head),
      .empty    (b_empty),
      .full     (b_full),
      /* verilator lint_off PINCONNECTEMPTY */  // level flags not needed here
      .afull    (),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wpath_lookup_beat_full = beat_full;
  assign wpath_lookup_row_full = row_full;

  // entries held at a link fall have their beats dropped and their rows padded, as have the rows of writes
  // that were still in their lookup at the fall
  assign cut = !link_served || (cut_left_q != '0);
  assign pad_mode = !link_served || (pad_left_q != '0) || (!row_empty && row_head.stale);
  assign beat_last = (beat_index_q == beat_head.req.len);
  assign drop_beat = (beat_head.kind == WKIND_DROP) || cut;
  assign mem_beat = (beat_head.kind == WKIND_MEM) && !cut;
  assign reg_beat = (beat_head.kind == WKIND_REG) && !cut;

  assign pos = BEAT_POS_W'(row_head.first) + BEAT_POS_W'(row_index_q);
  assign row_last = (row_index_q == row_head.len);
  assign row_close = pos[0] || row_last;
  assign row_out_free = !row_out_full;

  // host w ready is taken from registered state alone and leaves out the link, so a memory beat
  // presented in the fall cycle waits one cycle and is then dropped.
  assign take_ok = (!beat_last || !b_full) && ((beat_head.kind != WKIND_MEM) || (cut_left_q != '0) ||
                   ((pad_left_q == '0) && !row_head.stale && (!row_close || row_out_free)));
  assign hin_wready = !beat_empty && take_ok;
  assign w_fire = hin_wvalid && hin_wready;
  assign beat_pop = w_fire && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (w_fire) begin
      beat_index_q <= beat_last ? '0 : beat_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_left_q <= '0;
    end else if (!link_served) begin
      cut_left_q <= beat_count + WBEAT_COUNT_W'(lookup_wpath_beat_push) - WBEAT_COUNT_W'(beat_pop);
    end else if (beat_pop && (cut_left_q != '0)) begin
      cut_left_q <= cut_left_q - 1'b1;
    end
  end

  // register write data goes straight into its stream entry
  assign lane = beat_head.req.addr[BEAT_LSB-1:2];
  assign lane_data = hin_wdata[lane*REG_DATA_W+:REG_DATA_W];
  assign lane_strb = hin_wstrb[lane*WORD_STRB_W+:WORD_STRB_W];
  assign reg_dead = (lane_strb != '1);

  assign wpath_stream_fill = w_fire && reg_beat;
  assign wpath_stream_fill_data.slot = beat_head.slot;
  assign wpath_stream_fill_data.data = lane_data;
  assign wpath_stream_fill_data.dead = reg_dead;

  assign wpath_fault_push = w_fire && reg_beat && reg_dead;
  assign wpath_fault_rec = fault_record(beat_head.req, FAULT_REG);

  // GRP_ERR clear taken as live register data
  assign wpath_clear = w_fire && reg_beat && !reg_dead && beat_head.clear && lane_data[0];
  assign wpath_clear_group = beat_head.group;

  // B
  assign b_push_data.id = beat_head.req.id;
  assign b_push_data.resp = (drop_beat || (reg_beat && reg_dead)) ? RESP_SLVERR : RESP_OKAY;
  assign hin_bvalid = !b_empty;
  assign hin_bid = b_head.id;
  assign hin_bresp = b_head.resp;

  // row packing, beats placed by address bit 5
  assign place = w_fire && mem_beat;
  assign pad_emit = pad_mode && !row_empty && row_out_free;
  assign pad_end_index = row_close ? row_index_q : row_index_q + 1'b1;
  assign pad_last = (pad_end_index == row_head.len);
  assign pad_end_pos = BEAT_POS_W'(row_head.first) + BEAT_POS_W'(pad_end_index);
  assign row_emit = (place && row_close) || pad_emit;
  assign row_pop = (place && row_last) || (pad_emit && pad_last);

  always_comb begin
    row_next = '0;
    if (pad_emit) begin
      row_next.seg_last   = pad_last || (pad_end_pos == BLOCK_END_POS);
      row_next.burst_last = pad_last;
      row_next.drop       = pad_last;
    end else begin
      if (pos[0]) begin
        row_next.data = {hin_wdata, low_data_q};
        row_next.strb = {hin_wstrb, (row_index_q != '0) ? low_strb_q : HOST_STRB_W'(0)};
      end else begin
        row_next.data = {HOST_DATA_W'(0), hin_wdata};
        row_next.strb = {HOST_STRB_W'(0), hin_wstrb};
      end
      row_next.seg_last   = row_last || (pos == BLOCK_END_POS);
      row_next.burst_last = row_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_index_q <= '0;
    end else if (place) begin
      row_index_q <= row_last ? '0 : row_index_q + 1'b1;
    end else if (pad_emit) begin
      row_index_q <= pad_last ? '0 : pad_end_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_left_q <= '0;
    end else if (!link_served) begin
      pad_left_q <= row_count + WROW_COUNT_W'(lookup_wpath_row_push) - WROW_COUNT_W'(row_pop);
    end else if (row_pop && (pad_left_q != '0)) begin
      pad_left_q <= pad_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (place && !row_close) begin
      low_data_q <= hin_wdata;
      low_strb_q <= hin_wstrb;
    end
  end

  // the packer waits on a registered full flag and never on the write port grant, which spans
  // the four hosts. Two entries keep one row a cycle flowing while the grant pops the head.
  gdv_fifo #(
      .WIDTH($bits(wrow_t)),
      .DEPTH(ROW_OUT_DEPTH)
  ) u_row_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (row_emit),
      .push_data(row_next),
      .pop      (ingress_sched_row_valid && sched_ingress_row_ready),
      .head_data(ingress_sched_row),
      .empty    (row_out_empty),
      .full     (row_out_full),
      /* verilator lint_off PINCONNECTEMPTY */  // level flags not needed here
      .afull    (),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ingress_sched_row_valid = !row_out_empty;

  // every accepted write has its beats in and its rows handed on
  assign wpath_drain_idle = beat_empty && row_empty && row_out_empty;

endmodule
