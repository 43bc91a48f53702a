package gdv_route_pkg;
  import gdv_pkg::*;

  localparam int unsigned LANE_W = BLOCK_LSB - BEAT_LSB;
  localparam int unsigned SEGS_PER_SLOT = 2;
  localparam int unsigned ROW_QUEUE_DEPTH = 4;
  localparam int unsigned BANK_ROWS = RBUF_ROWS / 2;
  localparam int unsigned BANK_ROW_W = RBUF_ROW_W - 1;

  typedef enum logic [1:0] {
    PICK_MEM  = 2'd0,
    PICK_REG  = 2'd1,
    PICK_ZERO = 2'd2
  } pick_mode_e;

  // one read tracker of a slot
  typedef struct packed {
    logic [RD_TRK_W-1:0] tracker;
    logic [LANE_W-1:0] first_beat;
    logic [SEG_BEAT_W-1:0] beats;
    logic [WIN_W-1:0] window;
  } rd_seg_t;

  // slot handed from the order ring to the return sequencer
  typedef struct packed {
    logic [RD_SLOT_W-1:0] slot;
    logic [HOST_ID_W-1:0] id;
    logic [AXI_LEN_W-1:0] len;
    pick_mode_e mode;
    logic [SEGS_PER_SLOT-1:0] seg_valid;
    logic [SEGS_PER_SLOT-1:0] seg_arrived;
    rd_seg_t [SEGS_PER_SLOT-1:0] seg;
    logic [REG_DATA_W-1:0] data;
    logic [LANE_W-1:0] lane;
    axi_resp_e resp;
  } rd_pick_t;

  // row reserved on its way to a host port, data filled from the buffer in any order
  typedef struct packed {
    logic ram;
    logic [RBUF_ROW_W-1:0] row;
    logic bank;
    logic [RD_SLOT_W-1:0] slot;
    logic [HOST_ID_W-1:0] id;
    logic half_first;
    logic half_last;
    logic last;
    logic free;
    logic [WIN_W-1:0] window;
    logic [AXI_RESP_W-1:0] resp;
  } rd_entry_t;

endpackage
