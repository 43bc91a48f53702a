module gdv_apb_access
  import gdv_pkg::*;
#(
    parameter int unsigned ADDR_W = APB_ADDR_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [    ADDR_W-1:0] apb_paddr,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,
    output logic                  apb_regs_setup,
    output logic [    ADDR_W-1:0] apb_regs_addr,
    output logic                  apb_regs_write,
    input  logic [APB_DATA_W-1:0] regs_apb_rdata,
    input  logic                  regs_apb_error
);

  logic                  ready_q;
  logic                  write_q;
  logic                  read_done_q;
  logic [    ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] read_data_q;
  logic                  setup;
  logic                  access;
  logic                  read_capture;

  // an access that waited through reset is captured once reset ends
  assign setup  = apb_psel && !ready_q;
  assign access = apb_psel && apb_penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      read_done_q <= 1'b0;
    end else begin
      ready_q     <= setup || (ready_q && apb_psel && !apb_pready);
      read_done_q <= read_capture && apb_psel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      addr_q  <= '0;
    end else if (setup) begin
      write_q <= apb_pwrite;
      addr_q  <= apb_paddr;
    end
  end

  // a read waits one cycle to drive prdata from a flop
  assign read_capture = ready_q && !write_q && !read_done_q;

  always_ff @(posedge clk) begin
    if (read_capture) begin
      read_data_q <= regs_apb_rdata;
    end
  end

  assign apb_pready     = ready_q && (write_q || read_done_q);
  assign apb_prdata     = read_done_q ? read_data_q : '0;
  assign apb_pslverr    = apb_pready && access && regs_apb_error;

  assign apb_regs_setup = setup;
  assign apb_regs_addr  = addr_q;
  assign apb_regs_write = access && apb_pwrite && ready_q;

endmodule
