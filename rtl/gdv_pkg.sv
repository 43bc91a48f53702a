package gdv_pkg;

  // sizes
`ifdef GDV_SMALL
  localparam int unsigned NUM_HOSTS = 2;
  localparam int unsigned NUM_GROUPS = 2;
  localparam int unsigned NUM_WR_TRACKERS = 8;
  localparam int unsigned WR_RESERVE = 2;
  localparam int unsigned WR_CAP = 4;
  localparam int unsigned NUM_RD_TRACKERS = 8;
  localparam int unsigned RD_RESERVE = 1;
  localparam int unsigned RD_CAP = 4;
  localparam int unsigned RD_SLOTS = 8;
`else
  localparam int unsigned NUM_HOSTS = 4;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned NUM_WR_TRACKERS = 256;
  localparam int unsigned WR_RESERVE = 16;
  localparam int unsigned WR_CAP = 128;
  localparam int unsigned NUM_RD_TRACKERS = 128;
  localparam int unsigned RD_RESERVE = 8;
  localparam int unsigned RD_CAP = 64;
  localparam int unsigned RD_SLOTS = 64;
`endif

  localparam int unsigned NUM_EPOCHS = 4;
  localparam int unsigned NUM_WINDOWS = 16;
  localparam int unsigned NUM_OUT_WINDOWS = 8;
  localparam int unsigned NUM_SCRATCHPADS = 16;
  localparam int unsigned NUM_VECTORS = 8;
  localparam int unsigned FAULT_DEPTH = 16;
  localparam int unsigned HELD_READ_DEPTH = 4;
  localparam int unsigned REG_QUEUE_DEPTH = 4;
  localparam int unsigned LINE_BANKS = 4;
  localparam int unsigned LINE_COUNTERS = 128;
  localparam int unsigned LINE_COUNT_W = 8;
  localparam int unsigned EPOCH_COUNT_W = 8;
  localparam int unsigned WBUF_ROWS_PER_HOST = 16;
  localparam int unsigned WBUF_ROWS = NUM_HOSTS * WBUF_ROWS_PER_HOST;
  localparam int unsigned RBUF_ROWS_PER_TRACKER = 4;
  localparam int unsigned RBUF_ROWS = NUM_RD_TRACKERS * RBUF_ROWS_PER_TRACKER;
  localparam int unsigned DRR_WEIGHT_W = 4;

  // derived widths
  localparam int unsigned HOST_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int unsigned GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned EPOCH_W = $clog2(NUM_EPOCHS);
  localparam int unsigned WIN_W = $clog2(NUM_WINDOWS);
  localparam int unsigned OUT_WIN_W = $clog2(NUM_OUT_WINDOWS);
  localparam int unsigned OUT_WIN_ALL_W = $clog2(NUM_HOSTS * NUM_OUT_WINDOWS);
  localparam int unsigned VECTOR_W = $clog2(NUM_VECTORS);
  localparam int unsigned WR_TRK_W = $clog2(NUM_WR_TRACKERS);
  localparam int unsigned RD_TRK_W = $clog2(NUM_RD_TRACKERS);
  localparam int unsigned WR_SEQ_W = WR_TRK_W + 1;
  localparam int unsigned RD_SLOT_W = $clog2(RD_SLOTS);
  localparam int unsigned LINE_HASH_W = $clog2(LINE_COUNTERS);
  localparam int unsigned WBUF_ROW_W = $clog2(WBUF_ROWS);
  localparam int unsigned RBUF_ROW_W = $clog2(RBUF_ROWS);
  localparam int unsigned FAULT_COUNT_W = $clog2(FAULT_DEPTH) + 1;

  // host AXI slave and master
  localparam int unsigned HOST_DATA_W = 256;
  localparam int unsigned HOST_STRB_W = HOST_DATA_W / 8;
  localparam int unsigned HOST_ADDR_W = 64;
  localparam int unsigned HOST_ID_W = 8;
  localparam int unsigned HOST_USER_W = 3;
  localparam int unsigned HOST_M_ID_W = 9;

  // memory AXI master
  localparam int unsigned MEM_DATA_W = 512;
  localparam int unsigned MEM_STRB_W = MEM_DATA_W / 8;
  localparam int unsigned MEM_ADDR_W = 52;
  localparam int unsigned MEM_ID_W = 7;

  // firmware AXI slave and APB
  localparam int unsigned FW_DATA_W = 256;
  localparam int unsigned FW_STRB_W = FW_DATA_W / 8;
  localparam int unsigned FW_ADDR_W = 48;
  localparam int unsigned FW_ID_W = 8;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_PROT_W = 3;

  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned REG_OFFSET_W = 12;
  localparam int unsigned FLUSH_TAG_W = 16;
  localparam int unsigned FLUSH_SEQ_W = 16;
  localparam int unsigned COALESCE_W = 16;
  localparam int unsigned WIN_PAGE_LSB = 12;
  localparam int unsigned BEAT_LSB = 5;
  localparam int unsigned ROW_LSB = 6;
  localparam int unsigned BLOCK_LSB = 8;
  localparam int unsigned SEG_BEAT_W = 3;
  localparam int unsigned SEG_ROW_W = 2;

  // AXI encodings
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_SIZE_W-1:0] HOST_AXI_SIZE = 3'd5;
  localparam logic [AXI_SIZE_W-1:0] MEM_AXI_SIZE = 3'd6;

  typedef enum logic [AXI_RESP_W-1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // host bar holding the register file
  localparam logic [HOST_USER_W-1:0] REG_BAR = 3'd0;

  // host register file offsets (bar 0)
  localparam logic [REG_OFFSET_W-1:0] HREG_ID = 12'h000;
  localparam logic [REG_OFFSET_W-1:0] HREG_HOST_INFO = 12'h004;
  localparam logic [REG_OFFSET_W-1:0] HREG_FLUSH_REQ = 12'h010;
  localparam logic [REG_OFFSET_W-1:0] HREG_FLUSH_SYNC = 12'h020;
  localparam logic [REG_OFFSET_W-1:0] HREG_GRP_BASE = 12'h100;
  localparam int unsigned HREG_GRP_STRIDE = 'h20;
  localparam logic [REG_OFFSET_W-1:0] HREG_GRP_RECORD_LO = 12'h000;
  localparam logic [REG_OFFSET_W-1:0] HREG_GRP_RECORD_HI = 12'h004;
  localparam logic [REG_OFFSET_W-1:0] HREG_GRP_COALESCE = 12'h008;
  localparam logic [REG_OFFSET_W-1:0] HREG_GRP_ERR = 12'h00C;
  localparam logic [REG_OFFSET_W-1:0] HREG_GRP_SEQ = 12'h010;
  localparam logic [REG_OFFSET_W-1:0] HREG_MEM_ERR = 12'h200;
  localparam logic [REG_OFFSET_W-1:0] HREG_DB = 12'h300;
  localparam logic [REG_OFFSET_W-1:0] HREG_DB_CLR = 12'h304;
  localparam logic [REG_OFFSET_W-1:0] HREG_DB_MASK = 12'h308;
  localparam logic [REG_OFFSET_W-1:0] HREG_DB_MASK_SET = 12'h30C;
  localparam logic [REG_OFFSET_W-1:0] HREG_DB_MASK_CLR = 12'h310;
  localparam logic [REG_OFFSET_W-1:0] HREG_DB_SET = 12'h320;
  localparam logic [REG_OFFSET_W-1:0] HREG_SPAD = 12'h400;
  localparam logic [REG_OFFSET_W-1:0] HREG_FAULT_HEAD = 12'h500;
  localparam logic [REG_OFFSET_W-1:0] HREG_FAULT_POP = 12'h510;
  localparam logic [REG_OFFSET_W-1:0] HREG_FAULT_COUNT = 12'h514;
  localparam logic [REG_OFFSET_W-1:0] HREG_FAULT_OVF = 12'h518;
  localparam logic [REG_OFFSET_W-1:0] HREG_MSIX_TABLE = 12'h800;
  localparam int unsigned HREG_MSIX_STRIDE = 'h10;
  localparam logic [REG_OFFSET_W-1:0] HREG_MSIX_ADDR_LO = 12'h000;
  localparam logic [REG_OFFSET_W-1:0] HREG_MSIX_ADDR_HI = 12'h004;
  localparam logic [REG_OFFSET_W-1:0] HREG_MSIX_DATA = 12'h008;
  localparam logic [REG_OFFSET_W-1:0] HREG_MSIX_CTRL = 12'h00C;
  localparam logic [REG_OFFSET_W-1:0] HREG_MSIX_PBA = 12'h900;

  // host register fields
  localparam int unsigned REG_STRB_W = REG_DATA_W / 8;
  localparam int unsigned REG_WORD_LSB = $clog2(REG_STRB_W);
  localparam int unsigned HREG_PEER_SLOT_W = 2;
  localparam int unsigned HREG_GRP_SLOT_W = 3;
  localparam int unsigned HREG_GRP_REG_W = $clog2(HREG_GRP_STRIDE);
  localparam int unsigned HREG_MSIX_REG_W = $clog2(HREG_MSIX_STRIDE);
  localparam int unsigned HREG_FAULT_WORD_W = 2;
  localparam int unsigned DB_HOST_W = 8;
  localparam int unsigned RECORD_ADDR_LSB = 4;
  localparam int unsigned MSIX_ADDR_LSB = 2;

  // words of a fault record
  typedef enum logic [HREG_FAULT_WORD_W-1:0] {
    FAULT_WORD_ADDR_LO,
    FAULT_WORD_ADDR_HI,
    FAULT_WORD_INFO,
    FAULT_WORD_RESERVED
  } fault_word_e;

  // apb management file offsets
  localparam logic [APB_ADDR_W-1:0] AREG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] AREG_LINK_STATUS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] AREG_DRR_WEIGHT = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_MISS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_MISS_ADDR_LO = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_MISS_ADDR_HI = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] AREG_SPAD = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] AREG_HOST_BASE = 16'h1000;
  localparam int unsigned AREG_HOST_STRIDE = 'h400;
  localparam int unsigned AREG_WIN_STRIDE = 'h20;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_BASE_LO = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_BASE_HI = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_SIZE = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_XLAT_LO = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_XLAT_HI = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_ATTR = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_EN = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_SET_EN = 16'h0204;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_CLR_EN = 16'h0208;
  localparam logic [APB_ADDR_W-1:0] AREG_WIN_BUSY = 16'h020C;
  localparam logic [APB_ADDR_W-1:0] AREG_FAULT_CNT = 16'h0210;
  localparam logic [APB_ADDR_W-1:0] AREG_FAULT_DROP_CNT = 16'h0214;
  localparam logic [APB_ADDR_W-1:0] AREG_MEM_ERR_CNT = 16'h0218;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_WIN_BASE = 16'h2000;
  localparam int unsigned AREG_OUT_WIN_STRIDE = 'h20;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_BASE_LO = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_BASE_HI = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_SIZE = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_XLAT_LO = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_XLAT_HI = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_CTRL_BASE = 16'h2400;
  localparam int unsigned AREG_OUT_CTRL_STRIDE = 'h10;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_EN = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_SET_EN = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_CLR_EN = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] AREG_OUT_FAULT = 16'h000C;

  // apb register fields
  localparam int unsigned AREG_HOST_SLOT_W = 2;
  localparam int unsigned AREG_SIZE_W = 6;
  localparam int unsigned AREG_COUNT_W = APB_DATA_W;
  localparam int unsigned WIN_ATTR_GROUP_W = 2;

  typedef struct packed {
    logic [20:0]                 reserved_31_11;
    logic [HOST_USER_W-1:0]      bar;
    logic [1:0]                  reserved_7_6;
    logic [WIN_ATTR_GROUP_W-1:0] group;
    logic                        reserved_3;
    logic                        persistent;
    logic                        write;
    logic                        read;
  } win_attr_t;

  localparam logic [REG_DATA_W-1:0] BLOCK_ID = 32'h4744_0100;

  // msi-x vector numbers
  localparam logic [VECTOR_W-1:0] VEC_DOORBELL = 3'd4;
  localparam logic [VECTOR_W-1:0] VEC_FAULT = 3'd5;

  // flush record status codes
  typedef enum logic [7:0] {
    FLUSH_NONE = 8'h00,
    FLUSH_OK = 8'h01,
    FLUSH_ERROR = 8'h02
  } flush_status_e;

  typedef enum logic [3:0] {
    FAULT_NONE  = 4'd0,
    FAULT_MISS  = 4'd1,
    FAULT_PERM  = 4'd2,
    FAULT_BURST = 4'd3,
    FAULT_REG   = 4'd4
  } fault_cause_e;

  // ordered stream from ingress to the ordering point
  typedef enum logic [2:0] {
    SEG_WRITE = 3'd0,
    SEG_READ = 3'd1,
    SEG_FLUSH = 3'd2,
    SEG_SYNC = 3'd3,
    SEG_GRP_WRITE = 3'd4,
    SEG_REG_WRITE = 3'd5,
    SEG_REG_READ = 3'd6
  } seg_op_e;

  typedef struct packed {
    seg_op_e op;
    logic last;
    logic stale;
    logic [MEM_ADDR_W-1:0] addr;
    logic [SEG_BEAT_W-1:0] beats;
    logic [WIN_W-1:0] window;
    logic [GROUP_W-1:0] group;
    logic persistent;
    logic [RD_SLOT_W-1:0] rd_slot;
    logic [REG_OFFSET_W-1:0] reg_offset;
    logic [REG_DATA_W-1:0] reg_wdata;
  } seg_t;

  // packed write rows from ingress to the w buffer
  typedef struct packed {
    logic [MEM_DATA_W-1:0] data;
    logic [MEM_STRB_W-1:0] strb;
    logic seg_last;
    logic burst_last;
    logic drop;
  } wrow_t;

  // read order slot allocation from ingress to resp_route
  typedef struct packed {
    logic [RD_SLOT_W-1:0] slot;
    logic [HOST_ID_W-1:0] id;
    logic [AXI_LEN_W-1:0] len;
    logic fault;
  } rd_alloc_t;

  // memory write segment from the ordering point to mem_sched
  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic [MEM_ADDR_W-1:0] addr;
    logic [SEG_ROW_W-1:0] rows;
    logic persistent;
    logic burst_last;
    logic [WR_TRK_W-1:0] tracker;
  } aw_seg_t;

  // memory read segment from the ordering point to mem_sched
  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic [MEM_ADDR_W-1:0] addr;
    logic [SEG_ROW_W-1:0] rows;
    logic [RD_TRK_W-1:0] tracker;
  } ar_seg_t;

  // read tracker allocation from the ordering point to resp_route
  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic [RD_SLOT_W-1:0] slot;
    logic [RD_TRK_W-1:0] tracker;
    logic [BLOCK_LSB-BEAT_LSB-1:0] first_beat;
    logic [SEG_BEAT_W-1:0] beats;
    logic seg_last;
    logic [WIN_W-1:0] window;
    logic stale;
  } rd_trk_alloc_t;

  // flush path operation from the ordering point to gdv_flush
  typedef struct packed {
    logic [HOST_W-1:0] host;
    seg_op_e op;
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
    logic [FLUSH_TAG_W-1:0] tag;
    logic [RD_SLOT_W-1:0] rd_slot;
    logic [REG_OFFSET_W-1:0] reg_offset;
    logic [REG_DATA_W-1:0] reg_wdata;
    logic stale;
  } flush_op_t;

  // register operation from the ordering point to gdv_regs
  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic write;
    logic [REG_OFFSET_W-1:0] offset;
    logic [REG_DATA_W-1:0] wdata;
    logic [RD_SLOT_W-1:0] rd_slot;
    logic [WR_SEQ_W-1:0] barrier;
    logic stale;
  } reg_op_t;

  // single-beat read response into resp_route
  typedef struct packed {
    logic [RD_SLOT_W-1:0] slot;
    logic [REG_DATA_W-1:0] data;
    logic [BLOCK_LSB-BEAT_LSB-1:0] lane;
    axi_resp_e resp;
    logic stale;
  } reg_rsp_t;

  // memory b from resp_route to the tracker
  typedef struct packed {
    logic [HOST_W-1:0] host;
    axi_resp_e resp;
  } mem_b_t;

  // flush record and message request to gdv_outbound
  typedef struct packed {
    logic [HOST_ADDR_W-1:0] addr;
    logic [FLUSH_TAG_W-1:0] tag;
    logic [FLUSH_SEQ_W-1:0] seq;
    flush_status_e status;
    logic [GROUP_W-1:0] group;
  } record_req_t;

  // group register state seen by host register reads
  typedef struct packed {
    logic [HOST_ADDR_W-1:0] record_addr;
    logic [COALESCE_W-1:0] coalesce;
    logic err;
    logic [FLUSH_SEQ_W-1:0] seq_next;
    logic [FLUSH_SEQ_W-1:0] seq_done;
  } grp_state_t;

  // inbound window configuration
  typedef struct packed {
    logic en;
    logic [HOST_ADDR_W-1:WIN_PAGE_LSB] base;
    logic [HOST_ADDR_W-1:WIN_PAGE_LSB] mask;
    logic [MEM_ADDR_W-1:WIN_PAGE_LSB] xlat;
    logic rd;
    logic wr;
    logic persistent;
    logic [GROUP_W-1:0] group;
    logic [HOST_USER_W-1:0] bar;
  } win_cfg_t;

  // outbound window configuration
  typedef struct packed {
    logic en;
    logic [FW_ADDR_W-1:WIN_PAGE_LSB] base;
    logic [FW_ADDR_W-1:WIN_PAGE_LSB] mask;
    logic [HOST_ADDR_W-1:WIN_PAGE_LSB] xlat;
  } out_win_cfg_t;

  // fault record
  typedef struct packed {
    logic [HOST_ADDR_W-1:0] addr;
    logic [HOST_ID_W-1:0] id;
    logic [AXI_LEN_W-1:0] len;
    logic [HOST_USER_W-1:0] bar;
    logic write;
    fault_cause_e cause;
    logic [AXI_SIZE_W-1:0] size;
    logic [AXI_BURST_W-1:0] burst;
  } fault_rec_t;

  // fault record word as read through FAULT_HEAD
  typedef struct packed {
    logic [1:0]             reserved_31_30;
    logic [AXI_BURST_W-1:0] burst;
    logic                   reserved_27;
    logic [AXI_SIZE_W-1:0]  size;
    fault_cause_e           cause;
    logic                   write;
    logic [HOST_USER_W-1:0] bar;
    logic [AXI_LEN_W-1:0]   len;
    logic [HOST_ID_W-1:0]   id;
  } fault_info_t;

  // msi-x message as read at grant
  typedef struct packed {
    logic masked;
    logic [HOST_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] data;
  } msix_entry_t;

  // rows a segment occupies, minus one
  // only the offset within the 256-byte block matters
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SEG_ROW_W-1:0] seg_rows(input logic [MEM_ADDR_W-1:0] addr,
                                                    input logic [SEG_BEAT_W-1:0] beats);
    logic [BLOCK_LSB-BEAT_LSB-1:0] first_beat;
    logic [BLOCK_LSB-BEAT_LSB-1:0] last_beat;
    first_beat = addr[BLOCK_LSB-1:BEAT_LSB];
    last_beat  = first_beat + beats;
    return last_beat[BLOCK_LSB-BEAT_LSB-1:1] - first_beat[BLOCK_LSB-BEAT_LSB-1:1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // drain sequencer quiesce and status ports
  localparam int unsigned DRAIN_STATUS_LATENCY = 3;
  localparam int unsigned HOST_TRK_COUNT_W = $clog2(WR_CAP + 1);

  // one host and group as the status port returns it, sequences in GRP_SEQ order
  typedef struct packed {
    logic [FLUSH_SEQ_W-1:0]      seq_completed;
    logic [FLUSH_SEQ_W-1:0]      seq_assigned;
    logic                        last_error;
    logic                        error_pending;
    logic [HOST_TRK_COUNT_W-1:0] trackers;
    logic                        busy;
  } drain_status_t;

  // wrap-safe sequence compare: a has reached b
  function automatic logic seq_reached(input logic [WR_SEQ_W-1:0] a, input logic [WR_SEQ_W-1:0] b);
    logic [WR_SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[WR_SEQ_W-1];
  endfunction

  // index of the lowest set bit by a tree of halves, so it runs beside a one-hot search and not after it
  function automatic logic [RD_SLOT_W-1:0] lowest_index(input logic [RD_SLOTS-1:0] vector);
    logic [RD_SLOTS-1:0] found;
    logic [RD_SLOTS-1:0][RD_SLOT_W-1:0] index;
    found = vector;
    index = '0;
    for (int level = 0; level < RD_SLOT_W; level++) begin
      for (int node = 0; node < (RD_SLOTS >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | RD_SLOT_W'(1 << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return index[0];
  endfunction

endpackage
