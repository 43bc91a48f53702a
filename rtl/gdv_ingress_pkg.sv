package gdv_ingress_pkg;
  import gdv_pkg::*;

  localparam int unsigned STREAM_DEPTH = 4;
  localparam int unsigned STREAM_PTR_W = $clog2(STREAM_DEPTH);
  localparam int unsigned WBEAT_DEPTH = 4;
  localparam int unsigned WROW_DEPTH = 4;
  localparam int unsigned ROW_OUT_DEPTH = 2;
  localparam int unsigned BRESP_DEPTH = 4;
  localparam int unsigned WIN_COUNT_W = 9;
  localparam int unsigned RD_CREDIT_W = RD_SLOT_W + 1;
  localparam int unsigned LANE_W = BLOCK_LSB - BEAT_LSB;
  localparam int unsigned BEAT_POS_W = LANE_W + 1;

  // accepted AW or AR
  typedef struct packed {
    logic                   write;
    logic [HOST_ID_W-1:0]   id;
    logic [HOST_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic [HOST_USER_W-1:0] user;
  } host_req_t;

  // ordered stream queue entry, holding the first segment of a request
  typedef struct packed {
    seg_t                  seg;
    logic                  split;
    logic [SEG_BEAT_W-1:0] second_beats;
    logic                  need_beat;
  } stream_entry_t;

  typedef enum logic [1:0] {
    WKIND_MEM  = 2'd0,
    WKIND_REG  = 2'd1,
    WKIND_DROP = 2'd2
  } wkind_e;

  // w steering entry, one per accepted AW in AW order
  typedef struct packed {
    wkind_e                  kind;
    host_req_t               req;
    logic [STREAM_PTR_W-1:0] slot;
    logic                    clear;
    logic [GROUP_W-1:0]      group;
  } wbeat_entry_t;

  // row packing entry, one per memory write
  typedef struct packed {
    logic [LANE_W-1:0]     first;
    logic [SEG_BEAT_W-1:0] len;
    logic                  stale;
  } wrow_entry_t;

  // register write data handed to the stream queue
  typedef struct packed {
    logic [STREAM_PTR_W-1:0] slot;
    logic [REG_DATA_W-1:0]   data;
    logic                    dead;
  } reg_fill_t;

  function automatic fault_rec_t fault_record(input host_req_t req, input fault_cause_e cause);
    fault_rec_t rec;
    rec.addr  = req.addr;
    rec.id    = req.id;
    rec.len   = req.len;
    rec.bar   = req.user;
    rec.write = req.write;
    rec.cause = cause;
    rec.size  = req.size;
    rec.burst = req.burst;
    return rec;
  endfunction

endpackage
