module gdv_flush
  import gdv_pkg::*;
(
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic [NUM_HOSTS-1:0]                                 host_link_up,
  input  logic                                                 tracker_flush_op_valid,
  input  flush_op_t                                            tracker_flush_op,
  input  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_busy,
  input  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0][NUM_EPOCHS-1:0] tracker_flush_epoch_err,
  input  logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 tracker_flush_grp_err_set,
  output logic [NUM_HOSTS-1:0][NUM_GROUPS-1:0]                 flush_tracker_epoch_free,
  output logic [NUM_HOSTS-1:0]                                 flush_route_rsp_valid,
  output reg_rsp_t [NUM_HOSTS-1:0]                             flush_route_rsp,
  output grp_state_t [NUM_HOSTS-1:0][NUM_GROUPS-1:0]           flush_regs_grp_state,
  output logic [NUM_HOSTS-1:0]                                 flush_outbound_rec_valid,
  output record_req_t [NUM_HOSTS-1:0]                          flush_outbound_rec,
  input  logic [NUM_HOSTS-1:0]                                 outbound_flush_rec_ready
);

endmodule
