module gdv_regs_chk
  import gdv_pkg::*;
#(
    localparam int unsigned SPAD_IDX_W = $clog2(NUM_SCRATCHPADS)
) (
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
    input logic         [NUM_HOSTS-1:0]                      outbound_regs_msg_ready,
    input logic         [NUM_HOSTS-1:0]                      ingress_regs_fault_drop,
    input logic         [NUM_HOSTS-1:0]                      host_spad_wr_valid,
    input logic         [NUM_HOSTS-1:0][     SPAD_IDX_W-1:0] host_spad_wr_index,
    input logic         [NUM_HOSTS-1:0][     REG_DATA_W-1:0] host_spad_wr_data,
    input logic                                              apb_spad_wr_valid,
    input logic         [ SPAD_IDX_W-1:0]                    apb_spad_wr_index,
    input logic         [ REG_DATA_W-1:0]                    apb_spad_wr_data,
    input logic         [NUM_SCRATCHPADS-1:0][REG_DATA_W-1:0] spad_q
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

  fault_queue_overflow: cover property (@(posedge clk) disable iff (!rst_n) ingress_regs_fault_drop != '0);

  // scratchpad writes of one cycle land in the order host 0 to 3, then apb, so the last one is kept
  logic [NUM_SCRATCHPADS-1:0][REG_DATA_W-1:0] spad_expect;
  logic                                       spad_all_sources;

  always_comb begin
    for (int i = 0; i < NUM_SCRATCHPADS; i++) begin
      logic taken;
      taken          = apb_spad_wr_valid && (apb_spad_wr_index == SPAD_IDX_W'(i));
      spad_expect[i] = taken ? apb_spad_wr_data : spad_q[i];
      for (int s = NUM_HOSTS - 1; s >= 0; s--) begin
        if (!taken && host_spad_wr_valid[s] && (host_spad_wr_index[s] == SPAD_IDX_W'(i))) begin
          taken          = 1'b1;
          spad_expect[i] = host_spad_wr_data[s];
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> spad_q == $past(spad_expect));

  always_comb begin
    spad_all_sources = apb_spad_wr_valid && (host_spad_wr_valid == '1);
    for (int s = 0; s < NUM_HOSTS; s++) begin
      spad_all_sources = spad_all_sources && (host_spad_wr_index[s] == apb_spad_wr_index);
    end
  end

  spad_five_sources: cover property (@(posedge clk) disable iff (!rst_n) spad_all_sources);

endmodule

bind gdv_regs gdv_regs_chk u_chk (.*);
