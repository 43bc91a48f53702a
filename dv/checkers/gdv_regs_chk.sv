module gdv_regs_chk
  import gdv_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              apb_psel,
    input logic                                              apb_penable,
    input logic                                              apb_pready,
    input logic                                              apb_pslverr,
    input logic         [NUM_HOSTS-1:0]                      regs_route_rsp_valid,
    input reg_rsp_t     [NUM_HOSTS-1:0]                      regs_route_rsp,
    input logic         [NUM_HOSTS-1:0][  FAULT_COUNT_W-1:0] ingress_regs_fault_count,
    input logic         [NUM_HOSTS-1:0]                      regs_ingress_fault_pop,
    input win_cfg_t     [NUM_HOSTS-1:0][    NUM_WINDOWS-1:0] regs_ingress_win_cfg,
    input logic         [NUM_HOSTS-1:0][    NUM_WINDOWS-1:0] ingress_regs_win_busy,
    input logic         [NUM_HOSTS-1:0][   DRR_WEIGHT_W-1:0] regs_sched_weight,
    input out_win_cfg_t [NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] regs_outbound_win_cfg,
    input logic         [NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] outbound_regs_win_fault,
    input logic         [NUM_HOSTS-1:0]                      regs_outbound_msg_valid,
    input logic         [NUM_HOSTS-1:0][       VECTOR_W-1:0] regs_outbound_msg_vector,
    input logic         [NUM_HOSTS-1:0]                      outbound_regs_msg_ready
);

  // nothing valid in reset
  assert property (@(posedge clk) !rst_n |-> (regs_route_rsp_valid == '0)
                                          && (regs_outbound_msg_valid == '0) && !apb_pready);

  // apb answers in the access phase only
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    // message request held until taken
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_outbound_msg_valid[h] && !outbound_regs_msg_ready[h]
        |=> regs_outbound_msg_valid[h] && $stable(
        regs_outbound_msg_vector[h]
    ));

    // responses are never stale, and pops never hit an empty queue
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_route_rsp_valid[h] |-> !regs_route_rsp[h].stale && (regs_route_rsp[h].resp == RESP_OKAY));
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_ingress_fault_pop[h] |-> ingress_regs_fault_count[h] != '0);

    assert property (@(posedge clk) disable iff (!rst_n) regs_sched_weight[h] != '0);

    // window registers hold while enabled or busy
    for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_win
      assert property (@(posedge clk) disable iff (!rst_n)
          regs_ingress_win_cfg[h][w].en || ingress_regs_win_busy[h][w]
          |=> $stable(
          regs_ingress_win_cfg[h][w].base
      ) && $stable(
          regs_ingress_win_cfg[h][w].mask
      ) && $stable(
          regs_ingress_win_cfg[h][w].xlat
      ) && $stable(
          regs_ingress_win_cfg[h][w].rd
      ) && $stable(
          regs_ingress_win_cfg[h][w].wr
      ) && $stable(
          regs_ingress_win_cfg[h][w].persistent
      ) && $stable(
          regs_ingress_win_cfg[h][w].group
      ) && $stable(
          regs_ingress_win_cfg[h][w].bar
      ));
      assert property (@(posedge clk) disable iff (!rst_n)
          ((regs_ingress_win_cfg[h][w].mask + 1'b1) & regs_ingress_win_cfg[h][w].mask) == '0);
    end

    for (genvar w = 0; w < NUM_OUT_WINDOWS; w++) begin : g_out
      assert property (@(posedge clk) disable iff (!rst_n)
          regs_outbound_win_cfg[h][w].en
          |=> $stable(
          regs_outbound_win_cfg[h][w].base
      ) && $stable(
          regs_outbound_win_cfg[h][w].mask
      ) && $stable(
          regs_outbound_win_cfg[h][w].xlat
      ));
      assert property (@(posedge clk) disable iff (!rst_n)
          outbound_regs_win_fault[h][w] |=> !regs_outbound_win_cfg[h][w].en);
      assert property (@(posedge clk) disable iff (!rst_n)
          ((regs_outbound_win_cfg[h][w].mask + 1'b1) & regs_outbound_win_cfg[h][w].mask) == '0);
    end
  end

endmodule

bind gdv_regs gdv_regs_chk u_chk (.*);
