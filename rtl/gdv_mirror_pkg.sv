package gdv_mirror_pkg;

  // a build of the engine alone reads the bridge package and uses little of it
  /* verilator lint_off UNUSEDPARAM */

  import gdv_pkg::*;

  // sizes: one completion ring per memory AWID (the host number), one table entry per write tracker
  localparam int unsigned MIRROR_IDS = NUM_HOSTS;
  localparam int unsigned MIRROR_ENTRIES = NUM_WR_TRACKERS;
  localparam int unsigned MIRROR_RING_SLOTS = WR_CAP;
`ifdef GDV_SMALL
  localparam int unsigned MIRROR_LINK_BEATS = 4;
`else
  localparam int unsigned MIRROR_LINK_BEATS = 16;
`endif
  localparam int unsigned MIRROR_ID_W = HOST_W;
  localparam int unsigned MIRROR_ENTRY_W = $clog2(MIRROR_ENTRIES);
  localparam int unsigned MIRROR_SLOT_W = $clog2(MIRROR_RING_SLOTS);
  localparam int unsigned MIRROR_COUNT_W = $clog2(MIRROR_IDS * MIRROR_RING_SLOTS + 1);
  localparam int unsigned MIRROR_ID_COUNT_W = $clog2(MIRROR_RING_SLOTS + 1);

  // widths
  localparam int unsigned MIRROR_APB_ADDR_W = 8;
  localparam int unsigned LINK_ADDR_W = 64;
  localparam int unsigned LINK_ID_W = MEM_ID_W;
  localparam int unsigned MIRROR_BASE_W = LINK_ADDR_W - MEM_ADDR_W;
  localparam int unsigned MIRROR_BLOCK_W = MEM_ADDR_W - BLOCK_LSB;
  localparam int unsigned MIRROR_TIMEOUT_W = 24;
  localparam int unsigned MIRROR_COUNTER_W = 32;

  // reset values
  localparam logic [MIRROR_TIMEOUT_W-1:0] MIRROR_TIMEOUT_RESET = 24'h10_0000;

  // register offsets
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_ID = 8'h00;
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_CTRL = 8'h04;
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_CMD = 8'h08;
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_STATUS = 8'h0C;
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_IRQ_EN = 8'h10;
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_STATE = 8'h14;
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_BASE = 8'h18;
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_TIMEOUT = 8'h1C;
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_MISSED = 8'h20;
  localparam logic [MIRROR_APB_ADDR_W-1:0] MREG_HELD = 8'h24;

  localparam logic [APB_DATA_W-1:0] MIRROR_BLOCK_ID = 32'h4744_4D01;

  // MIRROR_CTRL and MIRROR_CMD bits
  localparam int unsigned MCTRL_EN = 0;
  localparam int unsigned MCMD_RESUME = 0;

  // MIRROR_STATUS and MIRROR_IRQ_EN bits
  localparam int unsigned MIRROR_EVENTS = 5;
  localparam int unsigned MEVENT_LINK_ERR = 0;
  localparam int unsigned MEVENT_TIMEOUT = 1;
  localparam int unsigned MEVENT_LINK_DOWN = 2;
  localparam int unsigned MEVENT_STALE_TIMEOUT = 3;
  localparam int unsigned MEVENT_MISSED = 4;

  typedef enum logic [1:0] {
    MIRROR_OFF    = 2'd0,
    MIRROR_SYNC   = 2'd1,
    MIRROR_BROKEN = 2'd2
  } mirror_state_e;

  // treatment of a write, fixed when it leaves the overlap check
  typedef enum logic [1:0] {
    KIND_PLAIN    = 2'd0,
    KIND_MIRRORED = 2'd1,
    KIND_BROKEN   = 2'd2
  } mirror_kind_e;

  // bridge AW as taken from the port
  typedef struct packed {
    logic [MEM_ID_W-1:0]    id;
    logic [MEM_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic                   persistent;
  } mirror_aw_t;

  // a write leaving the overlap check
  typedef struct packed {
    mirror_aw_t                aw;
    mirror_kind_e              kind;
    logic [MIRROR_ENTRY_W-1:0] entry;
  } mirror_issue_t;

  typedef struct packed {
    logic link_err;
    logic timeout;
    logic link_down;
  } mirror_cause_t;

  // completion side state for the register file, all from flops
  typedef struct packed {
    mirror_state_e             state;
    logic                      link_up;
    logic [MIRROR_COUNT_W-1:0] outstanding;
    logic [MIRROR_COUNT_W-1:0] owed;
    logic                      idle;
  } mirror_status_t;

  // events of one cycle
  typedef struct packed {
    mirror_cause_t cause;
    logic          stale_timeout;
    logic          missed;
  } mirror_event_t;

  // commands checked by the register file
  typedef struct packed {
    logic enter_sync;
    logic enter_off;
  } mirror_cmd_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
