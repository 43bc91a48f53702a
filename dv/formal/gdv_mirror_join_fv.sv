module gdv_mirror_join_fv
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
#(
    parameter int unsigned TIMEOUT_W = 2
) (
    input logic                           clk,
    input logic                           haz_issue_valid,
    input mirror_issue_t                  haz_issue,
    input logic                           mem_bvalid,
    input logic          [  MEM_ID_W-1:0] mem_bid,
    input logic          [AXI_RESP_W-1:0] mem_bresp,
    input logic                           link_bvalid,
    input logic          [ LINK_ID_W-1:0] link_bid,
    input logic          [AXI_RESP_W-1:0] link_bresp,
    input logic                           bmem_bready,
    input logic                           mirror_link_up,
    input mirror_cmd_t                    regs_join_cmd,
    input logic          [ TIMEOUT_W-1:0] timeout
);

  // reset in the first cycle only
  logic rst_n;
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // MIRROR_TIMEOUT of at most 3 cycles keeps the wait for a link B short
  /* verilator lint_off PINCONNECTEMPTY */
  gdv_mirror_join u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .haz_issue_valid    (haz_issue_valid),
      .haz_issue          (haz_issue),
      .join_haz_sync      (),
      .join_haz_broken    (),
      .join_haz_ring_ready(),
      .join_haz_free_valid(),
      .join_haz_free_entry(),
      .mem_bvalid         (mem_bvalid),
      .mem_bready         (),
      .mem_bid            (mem_bid),
      .mem_bresp          (mem_bresp),
      .link_bvalid        (link_bvalid),
      .link_bready        (),
      .link_bid           (link_bid),
      .link_bresp         (link_bresp),
      .bmem_bvalid        (),
      .bmem_bready        (bmem_bready),
      .bmem_bid           (),
      .bmem_bresp         (),
      .mirror_link_up     (mirror_link_up),
      .regs_join_cmd      (regs_join_cmd),
      .regs_join_timeout  (MIRROR_TIMEOUT_W'(timeout)),
      .join_regs_status   (),
      .join_regs_event    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
