module gdv_mirror_cover
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
#(
    localparam int unsigned IDS = MIRROR_IDS,
    localparam int unsigned ID_W = MIRROR_ID_W,
    localparam int unsigned ENTRIES = MIRROR_ENTRIES,
    localparam int unsigned ID_COUNT_W = MIRROR_ID_COUNT_W
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,

    input logic                               haz_issue_valid,
    input mirror_issue_t                      haz_issue,
    input logic                               haz_regs_held,
    input logic                               join_haz_free_valid,
    input logic          [MIRROR_ENTRY_W-1:0] join_haz_free_entry,
    input mirror_status_t                     join_regs_status,
    input mirror_event_t                      join_regs_event,
    input mirror_cmd_t                        regs_join_cmd,

    input logic                  bmem_bvalid,
    input logic                  bmem_bready,
    input logic [  MEM_ID_W-1:0] bmem_bid,
    input logic [AXI_RESP_W-1:0] bmem_bresp,
    input logic                  link_bvalid,
    input logic                  link_bready,
    input logic [ LINK_ID_W-1:0] link_bid,
    input logic [AXI_RESP_W-1:0] link_bresp,

    input logic                         apb_psel,
    input logic                         apb_penable,
    input logic                         apb_pwrite,
    input logic [MIRROR_APB_ADDR_W-1:0] apb_paddr,
    input logic [       APB_DATA_W-1:0] apb_pwdata,
    input logic                         apb_pready,
    input logic                         apb_pslverr,

    // owed link b of each id, inside the join
    input logic [IDS-1:0][ID_COUNT_W-1:0] join_owed
);

  // Treatments are followed per id up to the ring depth and one more in the output register, so 256 places
  // are enough.
  localparam int unsigned PLACES = 256;
  localparam int unsigned PLACE_W = $clog2(PLACES);

  logic                                   reset;
  mirror_state_e                          state;

  // treatment of every write by id, in issue order
  mirror_kind_e  [    IDS-1:0][PLACES-1:0] kind_q;
  logic          [    IDS-1:0][PLACE_W-1:0] issue_place_q;
  logic          [    IDS-1:0][PLACE_W-1:0] answer_place_q;

  // treatment of the write in each table entry
  logic          [ENTRIES-1:0]              entry_valid_q;
  logic          [ENTRIES-1:0]              entry_mirrored_q;
  logic          [ENTRIES-1:0]              entry_plain_q;
  logic                                     other_entry_q;

  // link b taken at the port, matched one cycle later
  logic                                     link_q;
  logic          [       ID_W-1:0]          link_id_q;
  logic          [ AXI_RESP_W-1:0]          link_resp_q;

  logic          [       ID_W-1:0]          issue_id;
  logic          [       ID_W-1:0]          answer_id;
  logic                                     answer;
  mirror_kind_e                             answer_kind;
  logic                                     unmirrored_entry;
  logic                                     other_entry;
  logic                                     owed_drop;
  logic                                     apb_write;

  assign reset = !rst_n || !rst_sync_n;
  assign state = join_regs_status.state;
  assign issue_id = haz_issue.aw.id[ID_W-1:0];
  assign answer_id = bmem_bid[ID_W-1:0];
  assign answer = bmem_bvalid && bmem_bready;
  assign answer_kind = kind_q[answer_id][answer_place_q[answer_id]];
  assign unmirrored_entry = (entry_valid_q & ~entry_mirrored_q) != '0;
  assign other_entry = (entry_valid_q & ~entry_plain_q) != '0;
  assign owed_drop = link_q && (join_owed[link_id_q] != '0);
  assign apb_write = apb_psel && apb_penable && apb_pready && apb_pwrite;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      issue_place_q  <= '0;
      answer_place_q <= '0;
      entry_valid_q  <= '0;
      other_entry_q  <= 1'b0;
      link_q         <= 1'b0;
    end else begin
      if (haz_issue_valid) begin
        kind_q[issue_id][issue_place_q[issue_id]] <= haz_issue.kind;
        issue_place_q[issue_id] <= issue_place_q[issue_id] + 1'b1;
      end
      if (answer) begin
        answer_place_q[answer_id] <= answer_place_q[answer_id] + 1'b1;
      end

      // an entry freed and given again in one cycle belongs to the new write
      if (join_haz_free_valid) begin
        entry_valid_q[join_haz_free_entry] <= 1'b0;
      end
      if (haz_issue_valid && haz_issue.aw.persistent) begin
        entry_valid_q[haz_issue.entry]    <= 1'b1;
        entry_mirrored_q[haz_issue.entry] <= haz_issue.kind == KIND_MIRRORED;
        entry_plain_q[haz_issue.entry]    <= haz_issue.kind == KIND_PLAIN;
      end
      other_entry_q <= other_entry;

      link_q <= link_bvalid && link_bready;
      if (link_bvalid && link_bready) begin
        link_id_q   <= link_bid[ID_W-1:0];
        link_resp_q <= link_bresp;
      end
    end
  end

  // states
  sync_to_broken :
  cover property (@(posedge clk) disable iff (reset) state == MIRROR_SYNC ##1 state == MIRROR_BROKEN);
  sync_to_off_outstanding :
  cover property (@(posedge clk) disable iff (reset)
      state == MIRROR_SYNC && join_regs_status.outstanding != '0 ##1 state == MIRROR_OFF);

  // responses
  plain_fabric_error :
  cover property (@(posedge clk) disable iff (reset) answer && (answer_kind == KIND_PLAIN) && bmem_bresp[1]);

  // The stage 2 match of an entry freed in the previous cycle can still hold, so no other treatment may be in
  // the table in that cycle either.
  hold_on_unmirrored_only :
  cover property (@(posedge clk) disable iff (reset)
      haz_regs_held && (entry_valid_q != '0) && !other_entry && !other_entry_q);
  sync_entered_unmirrored_outstanding :
  cover property (@(posedge clk) disable iff (reset) regs_join_cmd.enter_sync && unmirrored_entry);

  // owed link b
  owed_b_dropped_slverr :
  cover property (@(posedge clk) disable iff (reset) owed_drop && (link_resp_q == RESP_SLVERR));
  owed_b_dropped_okay :
  cover property (@(posedge clk) disable iff (reset) owed_drop && (link_resp_q == RESP_OKAY));

  // commands
  resume_refused_owed :
  cover property (@(posedge clk) disable iff (reset)
      apb_write && (apb_paddr == MREG_CMD) && apb_pwdata[MCMD_RESUME] && apb_pslverr && (state == MIRROR_BROKEN)
      && (join_regs_status.owed != '0));
  enable_refused_owed :
  cover property (@(posedge clk) disable iff (reset)
      apb_write && (apb_paddr == MREG_CTRL) && apb_pwdata[MCTRL_EN] && apb_pslverr && (state == MIRROR_OFF)
      && (join_regs_status.owed != '0));
  enable_in_break_cycle :
  cover property (@(posedge clk) disable iff (reset)
      apb_write && (apb_paddr == MREG_CTRL) && apb_pwdata[MCTRL_EN] && !apb_pslverr && (state == MIRROR_SYNC)
      && (join_regs_event.cause != '0));

endmodule

bind gdv_mirror gdv_mirror_cover u_cover (
    .*,
    .join_owed(u_join.owed)
);
