module gdv_mirror_hazard_fv
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;
(
    input logic                      clk,
    input logic                      bmem_awvalid,
    input logic [      MEM_ID_W-1:0] bmem_awid,
    input logic [    MEM_ADDR_W-1:0] bmem_awaddr,
    input logic [     AXI_LEN_W-1:0] bmem_awlen,
    input logic [    AXI_SIZE_W-1:0] bmem_awsize,
    input logic [   AXI_BURST_W-1:0] bmem_awburst,
    input logic                      bmem_awuser,
    input logic                      join_haz_sync,
    input logic                      join_haz_broken,
    input logic [    MIRROR_IDS-1:0] join_haz_ring_ready,
    input logic                      join_haz_free_valid,
    input logic [MIRROR_ENTRY_W-1:0] join_haz_free_entry,
    input logic                      fork_haz_ready
);

  // reset in the first cycle only
  logic rst_n;
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  /* verilator lint_off PINCONNECTEMPTY */
  gdv_mirror_hazard u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bmem_awvalid       (bmem_awvalid),
      .bmem_awready       (),
      .bmem_awid          (bmem_awid),
      .bmem_awaddr        (bmem_awaddr),
      .bmem_awlen         (bmem_awlen),
      .bmem_awsize        (bmem_awsize),
      .bmem_awburst       (bmem_awburst),
      .bmem_awuser        (bmem_awuser),
      .join_haz_sync      (join_haz_sync),
      .join_haz_broken    (join_haz_broken),
      .join_haz_ring_ready(join_haz_ring_ready),
      .join_haz_free_valid(join_haz_free_valid),
      .join_haz_free_entry(join_haz_free_entry),
      .fork_haz_ready     (fork_haz_ready),
      .haz_issue_valid    (),
      .haz_issue          (),
      .haz_regs_held      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
