package gdv_outbound_pkg;

  import gdv_pkg::*;

  localparam int unsigned OUT_INFLIGHT = 16;
  localparam int unsigned OUT_INFLIGHT_W = $clog2(OUT_INFLIGHT + 1);
  localparam int unsigned OUT_ID_ENTRIES = 8;
  localparam int unsigned OUT_KEY_W = 1 + HOST_W;
  localparam int unsigned OUT_RING_W = $clog2(OUT_INFLIGHT);
  localparam int unsigned RECORD_W = 128;
  localparam int unsigned RECORD_GROUP_W = 8;

  // host master ids of the bridge's own writes, firmware ids have the top bit clear
  localparam logic [HOST_M_ID_W-1:0] RECORD_ID = {1'b1, FW_ID_W'(0)};
  localparam logic [HOST_M_ID_W-1:0] MESSAGE_ID = {1'b1, FW_ID_W'(1)};

  // flush record, word 0 in the low bits
  typedef struct packed {
    logic [REG_DATA_W-1:0]             reserved;
    logic [REG_DATA_W-1:0]             host;
    logic [REG_DATA_W-FLUSH_SEQ_W-1:0] reserved_seq;
    logic [FLUSH_SEQ_W-1:0]            seq;
    flush_status_e                     status;
    logic [RECORD_GROUP_W-1:0]         group;
    logic [FLUSH_TAG_W-1:0]            tag;
  } record_t;

  // firmware request as accepted
  typedef struct packed {
    logic [FW_ID_W-1:0]     id;
    logic [FW_ADDR_W-1:0]   addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
  } fw_req_t;

  // firmware request after lookup
  typedef struct packed {
    logic [FW_ID_W-1:0]       id;
    logic                     hit;
    logic [OUT_WIN_ALL_W-1:0] window;
    logic [HOST_ADDR_W-1:0]   addr;
    logic [AXI_LEN_W-1:0]     len;
  } fw_issue_t;

  // firmware write beat
  typedef struct packed {
    logic [FW_DATA_W-1:0] data;
    logic [FW_STRB_W-1:0] strb;
    logic                 last;
  } fw_wbeat_t;

  // write routing, one entry per burst in aw order
  typedef struct packed {
    logic               hit;
    logic [HOST_W-1:0]  host;
    logic [FW_ID_W-1:0] id;
  } fw_wroute_t;

  // responses towards firmware
  typedef struct packed {
    logic [FW_ID_W-1:0] id;
    axi_resp_e          resp;
    logic               host_err;
  } fw_b_t;

  typedef struct packed {
    logic [FW_ID_W-1:0]   id;
    logic [FW_DATA_W-1:0] data;
    axi_resp_e            resp;
    logic                 last;
    logic                 host_err;
  } fw_r_t;

  // local error read, len + 1 beats
  typedef struct packed {
    logic [FW_ID_W-1:0]   id;
    logic [AXI_LEN_W-1:0] len;
  } fw_err_rd_t;

endpackage
