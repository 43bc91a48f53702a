package gdv_drain_pkg;

  // a build of the bridge alone reads the package and uses none of it
  /* verilator lint_off UNUSEDPARAM */

  import gdv_pkg::*;

  // widths
  localparam int unsigned DRAIN_APB_ADDR_W = 8;
  localparam int unsigned DRAIN_FILTER_W = 16;
  localparam int unsigned DRAIN_LIMIT_W = 24;
  localparam int unsigned DRAIN_TIME_W = 32;
  localparam int unsigned DRAIN_COUNT_W = 16;
  localparam int unsigned DRAIN_GLITCH_W = 16;
  localparam int unsigned DRAIN_LOG_ID_W = 32;
  localparam int unsigned DRAIN_AXI_ID_W = 4;
  localparam int unsigned DRAIN_AXI_IDS = 2 ** DRAIN_AXI_ID_W;
  localparam int unsigned DRAIN_SYNC_STAGES = 2;
  localparam int unsigned DRAIN_ENTRIES = NUM_HOSTS * NUM_GROUPS;
  localparam int unsigned DRAIN_ENTRY_W = $clog2(DRAIN_ENTRIES);
  localparam int unsigned DRAIN_LOG_ALIGN_LSB = 7;
  localparam int unsigned DRAIN_LOG_WORDS = MEM_DATA_W / APB_DATA_W;
  localparam int unsigned DRAIN_LOG_BEATS = 2;
  localparam int unsigned DRAIN_GATHER_CYCLES = DRAIN_ENTRIES + DRAIN_STATUS_LATENCY;

  // the log keeps four hosts of four groups whatever the build size
  localparam int unsigned DRAIN_LOG_HOSTS = 4;
  localparam int unsigned DRAIN_LOG_GROUPS = 4;
  localparam int unsigned DRAIN_LOG_PENDING_LSB = 16;
  localparam int unsigned DRAIN_LOG_TRACKERS_W = 8;

  // reset values
  localparam logic [DRAIN_FILTER_W-1:0] DRAIN_FILTER_RESET = 16'd16;
  localparam logic [DRAIN_LIMIT_W-1:0] DRAIN_LIMIT_RESET = 24'h10_0000;

  // register offsets
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_ID = 8'h00;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_CTRL = 8'h04;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_CMD = 8'h08;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_STATUS = 8'h0C;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_IRQ_EN = 8'h10;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_STATE = 8'h14;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_FILTER = 8'h18;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_LIMIT = 8'h1C;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_LOG_LIMIT = 8'h20;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_LOG_ADDR_LO = 8'h24;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_LOG_ADDR_HI = 8'h28;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_LOG_ID = 8'h2C;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_COUNT = 8'h30;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_ACK_TIME = 8'h34;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_DONE_TIME = 8'h38;
  localparam logic [DRAIN_APB_ADDR_W-1:0] DREG_GLITCH_COUNT = 8'h3C;

  localparam logic [APB_DATA_W-1:0] DRAIN_BLOCK_ID = 32'h4744_4401;
  localparam logic [APB_DATA_W-1:0] DRAIN_LOG_SIGNATURE = 32'h4744_4C47;
  localparam logic [DRAIN_TIME_W-1:0] DRAIN_TIME_NONE = '1;

  // DRAIN_CTRL and DRAIN_CMD bits
  localparam int unsigned CTRL_PF_EN = 0;
  localparam int unsigned CTRL_LOG_EN = 1;
  localparam int unsigned CMD_START = 0;
  localparam int unsigned CMD_RELEASE = 1;

  // DRAIN_STATUS and DRAIN_IRQ_EN bits
  localparam int unsigned DRAIN_EVENTS = 6;
  localparam int unsigned EVENT_DONE = 0;
  localparam int unsigned EVENT_TIMEOUT = 1;
  localparam int unsigned EVENT_LOG_ERR = 2;
  localparam int unsigned EVENT_LOG_TIMEOUT = 3;
  localparam int unsigned EVENT_PF_IGNORED = 4;
  localparam int unsigned EVENT_GLITCH = 5;

  typedef enum logic [2:0] {
    DRAIN_IDLE    = 3'd0,
    DRAIN_QUIESCE = 3'd1,
    DRAIN_GATHER  = 3'd2,
    DRAIN_LOG     = 3'd3,
    DRAIN_DONE    = 3'd4,
    DRAIN_RELEASE = 3'd5
  } drain_state_e;

  // causes of a drain
  typedef struct packed {
    logic start;
    logic power_fail;
  } drain_cause_t;

  // configuration taken at the trigger
  typedef struct packed {
    logic                                    log_enable;
    logic [DRAIN_LIMIT_W-1:0]                drain_limit;
    logic [DRAIN_LIMIT_W-1:0]                log_limit;
    logic [MEM_ADDR_W-1:DRAIN_LOG_ALIGN_LSB] log_addr;
    logic [DRAIN_LOG_ID_W-1:0]               log_id;
  } drain_cfg_t;

  // what the log takes from the sequence, stable from the end of gather to the next trigger
  typedef struct packed {
    logic [DRAIN_LOG_ID_W-1:0] log_id;
    logic [DRAIN_COUNT_W-1:0]  count;
    drain_cause_t              cause;
    logic                      clean;
    logic                      timeout;
    logic [DRAIN_TIME_W-1:0]   ack_time;
    logic [DRAIN_TIME_W-1:0]   quiesce_time;
  } drain_header_t;

  // DRAIN_STATE register
  typedef struct packed {
    logic [16:0]  reserved_31_15;
    logic         clean;
    logic         cause_start;
    logic         cause_power_fail;
    logic [1:0]   reserved_11_10;
    logic         warn_sync;
    logic         warn_filtered;
    logic         done_ok;
    logic         done;
    logic         ack;
    logic         request;
    logic         reserved_3;
    drain_state_e state;
  } drain_state_reg_t;

  // words of log beat 0
  localparam int unsigned LOG_WORD_SIGNATURE = 0;
  localparam int unsigned LOG_WORD_ID = 1;
  localparam int unsigned LOG_WORD_COUNT = 2;
  localparam int unsigned LOG_WORD_FLAGS = 3;
  localparam int unsigned LOG_WORD_ACK_TIME = 4;
  localparam int unsigned LOG_WORD_QUIESCE_TIME = 5;
  localparam int unsigned LOG_WORD_ERRORS = 6;
  localparam int unsigned LOG_WORD_TRACKERS = 7;
  localparam int unsigned LOG_WORD_BUSY = 8;

  // bits of the log flags word
  localparam int unsigned LOG_FLAG_CAUSE_PF = 0;
  localparam int unsigned LOG_FLAG_CAUSE_START = 1;
  localparam int unsigned LOG_FLAG_CLEAN = 4;
  localparam int unsigned LOG_FLAG_TIMEOUT = 5;
  localparam int unsigned LOG_FLAG_PROTECTED = 6;

  /* verilator lint_on UNUSEDPARAM */

endpackage
