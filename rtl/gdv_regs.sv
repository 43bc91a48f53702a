module gdv_regs
  import gdv_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic         [   NUM_HOSTS-1:0]                      host_link_up,
    input  logic                                                 apb_psel,
    input  logic                                                 apb_penable,
    input  logic                                                 apb_pwrite,
    input  logic         [  APB_ADDR_W-1:0]                      apb_paddr,
    input  logic         [  APB_DATA_W-1:0]                      apb_pwdata,
    input  logic         [APB_DATA_W/8-1:0]                      apb_pstrb,
    input  logic         [  APB_PROT_W-1:0]                      apb_pprot,
    output logic                                                 apb_pready,
    output logic         [  APB_DATA_W-1:0]                      apb_prdata,
    output logic                                                 apb_pslverr,
    input  logic                                                 tracker_regs_op_valid,
    input  reg_op_t                                              tracker_regs_op,
    output logic         [   NUM_HOSTS-1:0]                      regs_tracker_op_afull,
    input  logic         [   NUM_HOSTS-1:0][       WR_SEQ_W-1:0] tracker_regs_retire_seq,
    input  logic         [   NUM_HOSTS-1:0]                      tracker_regs_mem_err,
    input  logic         [   NUM_HOSTS-1:0]                      tracker_regs_err_count,
    output logic         [   NUM_HOSTS-1:0]                      regs_route_rsp_valid,
    output reg_rsp_t     [   NUM_HOSTS-1:0]                      regs_route_rsp,
    output win_cfg_t     [   NUM_HOSTS-1:0][    NUM_WINDOWS-1:0] regs_ingress_win_cfg,
    input  logic         [   NUM_HOSTS-1:0][    NUM_WINDOWS-1:0] ingress_regs_win_busy,
    input  fault_rec_t   [   NUM_HOSTS-1:0]                      ingress_regs_fault_head,
    input  logic         [   NUM_HOSTS-1:0][  FAULT_COUNT_W-1:0] ingress_regs_fault_count,
    input  logic         [   NUM_HOSTS-1:0]                      ingress_regs_fault_push,
    input  logic         [   NUM_HOSTS-1:0]                      ingress_regs_fault_drop,
    output logic         [   NUM_HOSTS-1:0]                      regs_ingress_fault_pop,
    input  grp_state_t   [   NUM_HOSTS-1:0][     NUM_GROUPS-1:0] flush_regs_grp_state,
    output logic         [   NUM_HOSTS-1:0][   DRR_WEIGHT_W-1:0] regs_sched_weight,
    output out_win_cfg_t [   NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] regs_outbound_win_cfg,
    input  logic         [   NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] outbound_regs_win_fault,
    input  logic                                                 outbound_regs_miss,
    input  logic         [   FW_ADDR_W-1:0]                      outbound_regs_miss_addr,
    output logic         [   NUM_HOSTS-1:0]                      regs_outbound_msg_valid,
    output logic         [   NUM_HOSTS-1:0][       VECTOR_W-1:0] regs_outbound_msg_vector,
    input  logic         [   NUM_HOSTS-1:0]                      outbound_regs_msg_ready,
    input  logic         [   NUM_HOSTS-1:0][       VECTOR_W-1:0] outbound_regs_msix_vector,
    output msix_entry_t  [   NUM_HOSTS-1:0]                      regs_outbound_msix,
    input  logic         [   NUM_HOSTS-1:0]                      outbound_regs_pba_set_valid,
    input  logic         [   NUM_HOSTS-1:0][       VECTOR_W-1:0] outbound_regs_pba_set_vector,
    output logic         [   NUM_HOSTS-1:0]                      regs_drain_busy
);

  localparam int unsigned SPAD_IDX_W = $clog2(NUM_SCRATCHPADS);

  // per-host register files
  logic [      NUM_HOSTS-1:0]                 host_peer_db_set_valid;
  logic [      NUM_HOSTS-1:0][    HOST_W-1:0] host_peer_db_set_peer;
  logic [      NUM_HOSTS-1:0][ DB_HOST_W-1:0] host_peer_db_set_bits;
  logic [      NUM_HOSTS-1:0][REG_DATA_W-1:0] peer_host_db_set;
  logic [      NUM_HOSTS-1:0]                 host_spad_wr_valid;
  logic [      NUM_HOSTS-1:0][SPAD_IDX_W-1:0] host_spad_wr_index;
  logic [      NUM_HOSTS-1:0][REG_DATA_W-1:0] host_spad_wr_data;
  logic                                       apb_spad_wr_valid;
  logic [     SPAD_IDX_W-1:0]                 apb_spad_wr_index;
  logic [     REG_DATA_W-1:0]                 apb_spad_wr_data;
  logic [NUM_SCRATCHPADS-1:0][REG_DATA_W-1:0] spad_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    gdv_regs_host #(
        .HOST(h)
    ) u_host (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .host_link_up                (host_link_up[h]),
        .tracker_regs_op_valid       (tracker_regs_op_valid),
        .tracker_regs_op             (tracker_regs_op),
        .regs_tracker_op_afull       (regs_tracker_op_afull[h]),
        .tracker_regs_retire_seq     (tracker_regs_retire_seq[h]),
        .tracker_regs_mem_err        (tracker_regs_mem_err[h]),
        .regs_route_rsp_valid        (regs_route_rsp_valid[h]),
        .regs_route_rsp              (regs_route_rsp[h]),
        .host_peer_db_set_valid      (host_peer_db_set_valid[h]),
        .host_peer_db_set_peer       (host_peer_db_set_peer[h]),
        .host_peer_db_set_bits       (host_peer_db_set_bits[h]),
        .peer_host_db_set            (peer_host_db_set[h]),
        .host_spad_wr_valid          (host_spad_wr_valid[h]),
        .host_spad_wr_index          (host_spad_wr_index[h]),
        .host_spad_wr_data           (host_spad_wr_data[h]),
        .spad_host_data              (spad_q),
        .ingress_regs_fault_head     (ingress_regs_fault_head[h]),
        .ingress_regs_fault_count    (ingress_regs_fault_count[h]),
        .ingress_regs_fault_drop     (ingress_regs_fault_drop[h]),
        .regs_ingress_fault_pop      (regs_ingress_fault_pop[h]),
        .flush_regs_grp_state        (flush_regs_grp_state[h]),
        .regs_outbound_msg_valid     (regs_outbound_msg_valid[h]),
        .regs_outbound_msg_vector    (regs_outbound_msg_vector[h]),
        .outbound_regs_msg_ready     (outbound_regs_msg_ready[h]),
        .outbound_regs_msix_vector   (outbound_regs_msix_vector[h]),
        .regs_outbound_msix          (regs_outbound_msix[h]),
        .outbound_regs_pba_set_valid (outbound_regs_pba_set_valid[h]),
        .outbound_regs_pba_set_vector(outbound_regs_pba_set_vector[h]),
        .regs_drain_busy             (regs_drain_busy[h])
    );
  end

  // doorbell sets, byte s of each peer belongs to host s
  always_comb begin
    peer_host_db_set = '0;
    for (int p = 0; p < NUM_HOSTS; p++) begin
      for (int s = 0; s < NUM_HOSTS; s++) begin
        if (host_peer_db_set_valid[s] && (host_peer_db_set_peer[s] == HOST_W'(p))) begin
          peer_host_db_set[p][DB_HOST_W*s+:DB_HOST_W] = host_peer_db_set_bits[s];
        end
      end
    end
  end

  // scratchpads, same-cycle writes applied host 0 to 3 then apb
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_q <= '0;
    end else begin
      for (int i = 0; i < NUM_SCRATCHPADS; i++) begin
        logic [REG_DATA_W-1:0] spad_next;
        spad_next = spad_q[i];
        for (int s = 0; s < NUM_HOSTS; s++) begin
          if (host_spad_wr_valid[s] && (host_spad_wr_index[s] == SPAD_IDX_W'(i))) begin
            spad_next = host_spad_wr_data[s];
          end
        end
        if (apb_spad_wr_valid && (apb_spad_wr_index == SPAD_IDX_W'(i))) begin
          spad_next = apb_spad_wr_data;
        end
        spad_q[i] <= spad_next;
      end
    end
  end

  gdv_regs_apb u_apb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_link_up           (host_link_up),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pready             (apb_pready),
      .apb_prdata             (apb_prdata),
      .apb_pslverr            (apb_pslverr),
      .regs_ingress_win_cfg   (regs_ingress_win_cfg),
      .ingress_regs_win_busy  (ingress_regs_win_busy),
      .ingress_regs_fault_push(ingress_regs_fault_push),
      .ingress_regs_fault_drop(ingress_regs_fault_drop),
      .tracker_regs_err_count (tracker_regs_err_count),
      .regs_sched_weight      (regs_sched_weight),
      .regs_outbound_win_cfg  (regs_outbound_win_cfg),
      .outbound_regs_win_fault(outbound_regs_win_fault),
      .outbound_regs_miss     (outbound_regs_miss),
      .outbound_regs_miss_addr(outbound_regs_miss_addr),
      .apb_spad_wr_valid      (apb_spad_wr_valid),
      .apb_spad_wr_index      (apb_spad_wr_index),
      .apb_spad_wr_data       (apb_spad_wr_data),
      .spad_apb_data          (spad_q)
  );

  // pprot carries no meaning for this file
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot;

endmodule
