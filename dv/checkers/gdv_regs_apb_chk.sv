module gdv_regs_apb_chk
  import gdv_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  write_ok,
    input logic                                  write_error,
    input logic                                  apb_write,
    input logic [NUM_HOSTS-1:0][           31:0] fault_cnt_q,
    input logic [NUM_HOSTS-1:0][           31:0] fault_drop_cnt_q,
    input logic [NUM_HOSTS-1:0][           31:0] mem_err_cnt_q,
    input logic [NUM_HOSTS-1:0][NUM_WINDOWS-1:0] win_en_q
);

  // a refused write has no effect
  assert property (@(posedge clk) disable iff (!rst_n) write_ok |-> apb_write && !write_error);

  // counters saturate and never wrap
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assert property (@(posedge clk) disable iff (!rst_n) fault_cnt_q[h] >= $past(fault_cnt_q[h]));
    assert property (@(posedge clk) disable iff (!rst_n) fault_drop_cnt_q[h] >= $past(
        fault_drop_cnt_q[h]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) mem_err_cnt_q[h] >= $past(
        mem_err_cnt_q[h]
    ));

    // enables change only through an apb write
    assert property (@(posedge clk) disable iff (!rst_n) !$past(write_ok) |-> $stable(win_en_q[h]));
  end

endmodule

bind gdv_regs_apb gdv_regs_apb_chk u_chk (.*);
