module gdv_regs_apb
  import gdv_pkg::*;
(
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic         [              NUM_HOSTS-1:0]                      host_link_up,
    input  logic                                                            apb_psel,
    input  logic                                                            apb_penable,
    input  logic                                                            apb_pwrite,
    input  logic         [             APB_ADDR_W-1:0]                      apb_paddr,
    input  logic         [             APB_DATA_W-1:0]                      apb_pwdata,
    input  logic         [           APB_DATA_W/8-1:0]                      apb_pstrb,
    output logic                                                            apb_pready,
    output logic         [             APB_DATA_W-1:0]                      apb_prdata,
    output logic                                                            apb_pslverr,
    output win_cfg_t     [              NUM_HOSTS-1:0][    NUM_WINDOWS-1:0] regs_ingress_win_cfg,
    input  logic         [              NUM_HOSTS-1:0][    NUM_WINDOWS-1:0] ingress_regs_win_busy,
    input  logic         [              NUM_HOSTS-1:0]                      ingress_regs_fault_push,
    input  logic         [              NUM_HOSTS-1:0]                      ingress_regs_fault_drop,
    input  logic         [              NUM_HOSTS-1:0]                      tracker_regs_err_count,
    output logic         [              NUM_HOSTS-1:0][   DRR_WEIGHT_W-1:0] regs_sched_weight,
    output out_win_cfg_t [              NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] regs_outbound_win_cfg,
    input  logic         [              NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] outbound_regs_win_fault,
    input  logic                                                            outbound_regs_miss,
    input  logic         [              FW_ADDR_W-1:0]                      outbound_regs_miss_addr,
    output logic                                                            apb_spad_wr_valid,
    output logic         [$clog2(NUM_SCRATCHPADS)-1:0]                      apb_spad_wr_index,
    output logic         [             REG_DATA_W-1:0]                      apb_spad_wr_data,
    input  logic         [        NUM_SCRATCHPADS-1:0][     REG_DATA_W-1:0] spad_apb_data
);

  localparam int unsigned SPAD_IDX_W = $clog2(NUM_SCRATCHPADS);
  localparam logic [AREG_SIZE_W-1:0] WIN_SIZE_MIN = AREG_SIZE_W'(WIN_PAGE_LSB);
  localparam logic [AREG_SIZE_W-1:0] WIN_SIZE_MAX = AREG_SIZE_W'(MEM_ADDR_W);
  localparam logic [AREG_SIZE_W-1:0] OUT_SIZE_MAX = AREG_SIZE_W'(FW_ADDR_W);
  localparam int unsigned IN_PAGE_W = HOST_ADDR_W - WIN_PAGE_LSB;
  localparam int unsigned XLAT_PAGE_W = MEM_ADDR_W - WIN_PAGE_LSB;
  localparam int unsigned OUT_PAGE_W = FW_ADDR_W - WIN_PAGE_LSB;
  localparam int unsigned LO_PAGE_W = APB_DATA_W - WIN_PAGE_LSB;
  localparam int unsigned XLAT_HI_W = XLAT_PAGE_W - LO_PAGE_W;
  localparam int unsigned OUT_HI_W = OUT_PAGE_W - LO_PAGE_W;

  localparam int unsigned WIN_OFF_W = $clog2(AREG_WIN_STRIDE);
  localparam int unsigned HOST_OFF_W = $clog2(AREG_HOST_STRIDE);
  localparam int unsigned OUT_OFF_W = $clog2(AREG_OUT_WIN_STRIDE);
  localparam int unsigned CTRL_OFF_W = $clog2(AREG_OUT_CTRL_STRIDE);
  localparam int unsigned DRR_SPAN_W = REG_WORD_LSB + AREG_HOST_SLOT_W;
  localparam int unsigned SPAD_SPAN_W = REG_WORD_LSB + SPAD_IDX_W;
  localparam int unsigned HOST_SPAN_W = HOST_OFF_W + AREG_HOST_SLOT_W;
  localparam int unsigned OUT_SPAN_W = OUT_OFF_W + OUT_WIN_ALL_W;
  localparam int unsigned CTRL_SPAN_W = CTRL_OFF_W + AREG_HOST_SLOT_W;

  typedef enum logic [3:0] {
    AREA_NONE,
    AREA_ID,
    AREA_LINK,
    AREA_DRR,
    AREA_OUT_MISS,
    AREA_MISS_LO,
    AREA_MISS_HI,
    AREA_SPAD,
    AREA_WIN,
    AREA_HOST_CTRL,
    AREA_OUT_WIN,
    AREA_OUT_CTRL
  } area_e;

  typedef enum logic [3:0] {
    FIELD_NONE,
    FIELD_BASE_LO,
    FIELD_BASE_HI,
    FIELD_SIZE,
    FIELD_XLAT_LO,
    FIELD_XLAT_HI,
    FIELD_ATTR,
    FIELD_EN,
    FIELD_SET_EN,
    FIELD_CLR_EN,
    FIELD_BUSY,
    FIELD_FAULT_CNT,
    FIELD_FAULT_DROP_CNT,
    FIELD_MEM_ERR_CNT,
    FIELD_OUT_FAULT
  } field_e;

  typedef struct packed {
    logic [IN_PAGE_W-1:0]        base;
    logic [AREG_SIZE_W-1:0]      size;
    logic [XLAT_PAGE_W-1:0]      xlat;
    logic                        rd;
    logic                        wr;
    logic                        persistent;
    logic [WIN_ATTR_GROUP_W-1:0] group;
    logic [HOST_USER_W-1:0]      bar;
  } win_reg_t;

  // the size is kept as its page mask to keep the decode out of the outbound lookup
  typedef struct packed {
    logic [OUT_PAGE_W-1:0] base;
    logic [OUT_PAGE_W-1:0] mask;
    logic [IN_PAGE_W-1:0]  xlat;
  } out_reg_t;

  localparam win_reg_t WIN_RESET = '{size: WIN_SIZE_MIN, default: '0};
  localparam out_reg_t OUT_RESET = '0;


  // address decode
  area_e                         area;
  field_e                        field;
  logic   [          HOST_W-1:0] area_host;
  logic   [AREG_HOST_SLOT_W-1:0] addr_host;
  logic   [       WIN_OFF_W-1:0] win_offset;
  logic   [      HOST_OFF_W-1:0] host_offset;
  logic   [       OUT_OFF_W-1:0] out_offset;
  logic   [      CTRL_OFF_W-1:0] ctrl_offset;

  assign win_offset  = apb_paddr[WIN_OFF_W-1:0];
  assign host_offset = apb_paddr[HOST_OFF_W-1:0];
  assign out_offset  = apb_paddr[OUT_OFF_W-1:0];
  assign ctrl_offset = apb_paddr[CTRL_OFF_W-1:0];

  always_comb begin
    area      = AREA_NONE;
    field     = FIELD_NONE;
    addr_host = '0;

    // global registers
    if (apb_paddr == AREG_ID) begin
      area = AREA_ID;
    end else if (apb_paddr == AREG_LINK_STATUS) begin
      area = AREA_LINK;
    end else if (apb_paddr[APB_ADDR_W-1:DRR_SPAN_W] == AREG_DRR_WEIGHT[APB_ADDR_W-1:DRR_SPAN_W]) begin
      area      = AREA_DRR;
      addr_host = apb_paddr[REG_WORD_LSB+:AREG_HOST_SLOT_W];
    end else if (apb_paddr == AREG_OUT_MISS) begin
      area = AREA_OUT_MISS;
    end else if (apb_paddr == AREG_OUT_MISS_ADDR_LO) begin
      area = AREA_MISS_LO;
    end else if (apb_paddr == AREG_OUT_MISS_ADDR_HI) begin
      area = AREA_MISS_HI;
    end else if (apb_paddr[APB_ADDR_W-1:SPAD_SPAN_W] == AREG_SPAD[APB_ADDR_W-1:SPAD_SPAN_W]) begin
      area = AREA_SPAD;

      // inbound windows and host control
    end else if (apb_paddr[APB_ADDR_W-1:HOST_SPAN_W] == AREG_HOST_BASE[APB_ADDR_W-1:HOST_SPAN_W]) begin
      addr_host = apb_paddr[HOST_OFF_W+:AREG_HOST_SLOT_W];
      if (32'(host_offset) < NUM_WINDOWS * AREG_WIN_STRIDE) begin
        area = AREA_WIN;
        case (win_offset)
          AREG_WIN_BASE_LO[WIN_OFF_W-1:0]: field = FIELD_BASE_LO;
          AREG_WIN_BASE_HI[WIN_OFF_W-1:0]: field = FIELD_BASE_HI;
          AREG_WIN_SIZE[WIN_OFF_W-1:0]: field = FIELD_SIZE;
          AREG_WIN_XLAT_LO[WIN_OFF_W-1:0]: field = FIELD_XLAT_LO;
          AREG_WIN_XLAT_HI[WIN_OFF_W-1:0]: field = FIELD_XLAT_HI;
          AREG_WIN_ATTR[WIN_OFF_W-1:0]: field = FIELD_ATTR;
          default: area = AREA_NONE;
        endcase
      end else begin
        area = AREA_HOST_CTRL;
        case (host_offset)
          AREG_WIN_EN[HOST_OFF_W-1:0]: field = FIELD_EN;
          AREG_WIN_SET_EN[HOST_OFF_W-1:0]: field = FIELD_SET_EN;
          AREG_WIN_CLR_EN[HOST_OFF_W-1:0]: field = FIELD_CLR_EN;
          AREG_WIN_BUSY[HOST_OFF_W-1:0]: field = FIELD_BUSY;
          AREG_FAULT_CNT[HOST_OFF_W-1:0]: field = FIELD_FAULT_CNT;
          AREG_FAULT_DROP_CNT[HOST_OFF_W-1:0]: field = FIELD_FAULT_DROP_CNT;
          AREG_MEM_ERR_CNT[HOST_OFF_W-1:0]: field = FIELD_MEM_ERR_CNT;
          default: area = AREA_NONE;
        endcase
      end

      // outbound windows and their control
    end else if (apb_paddr[APB_ADDR_W-1:OUT_SPAN_W] == AREG_OUT_WIN_BASE[APB_ADDR_W-1:OUT_SPAN_W]) begin
      addr_host = apb_paddr[OUT_OFF_W+OUT_WIN_W+:AREG_HOST_SLOT_W];
      area = AREA_OUT_WIN;
      case (out_offset)
        AREG_OUT_BASE_LO[OUT_OFF_W-1:0]: field = FIELD_BASE_LO;
        AREG_OUT_BASE_HI[OUT_OFF_W-1:0]: field = FIELD_BASE_HI;
        AREG_OUT_SIZE[OUT_OFF_W-1:0]: field = FIELD_SIZE;
        AREG_OUT_XLAT_LO[OUT_OFF_W-1:0]: field = FIELD_XLAT_LO;
        AREG_OUT_XLAT_HI[OUT_OFF_W-1:0]: field = FIELD_XLAT_HI;
        default: area = AREA_NONE;
      endcase
    end else if (apb_paddr[APB_ADDR_W-1:CTRL_SPAN_W] == AREG_OUT_CTRL_BASE[APB_ADDR_W-1:CTRL_SPAN_W]) begin
      addr_host = apb_paddr[CTRL_OFF_W+:AREG_HOST_SLOT_W];
      area = AREA_OUT_CTRL;
      case (ctrl_offset)
        AREG_OUT_EN[CTRL_OFF_W-1:0]: field = FIELD_EN;
        AREG_OUT_SET_EN[CTRL_OFF_W-1:0]: field = FIELD_SET_EN;
        AREG_OUT_CLR_EN[CTRL_OFF_W-1:0]: field = FIELD_CLR_EN;
        AREG_OUT_FAULT[CTRL_OFF_W-1:0]: field = FIELD_OUT_FAULT;
        default: area = AREA_NONE;
      endcase
    end

    if ((apb_paddr[REG_WORD_LSB-1:0] != '0) || (32'(addr_host) >= NUM_HOSTS)) begin
      area = AREA_NONE;
    end
  end

  assign area_host = HOST_W'(addr_host);

  // register state
  win_reg_t [ NUM_HOSTS-1:0][    NUM_WINDOWS-1:0] win_q;
  logic     [ NUM_HOSTS-1:0][    NUM_WINDOWS-1:0] win_en_q;
  out_reg_t [ NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] out_q;
  logic     [ NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] out_en_q;
  logic     [ NUM_HOSTS-1:0][NUM_OUT_WINDOWS-1:0] out_fault_q;
  logic     [ NUM_HOSTS-1:0][   DRR_WEIGHT_W-1:0] weight_q;
  logic                                           out_miss_q;
  logic     [ FW_ADDR_W-1:0]                      out_miss_addr_q;
  logic     [ NUM_HOSTS-1:0][   AREG_COUNT_W-1:0] fault_cnt_q;
  logic     [ NUM_HOSTS-1:0][   AREG_COUNT_W-1:0] fault_drop_cnt_q;
  logic     [ NUM_HOSTS-1:0][   AREG_COUNT_W-1:0] mem_err_cnt_q;

  // decode held from the setup phase
  area_e                                          area_q;
  field_e                                         field_q;
  logic     [    HOST_W-1:0]                      area_host_q;
  logic     [     WIN_W-1:0]                      area_window_q;
  logic     [ OUT_WIN_W-1:0]                      area_out_window_q;
  logic     [SPAD_IDX_W-1:0]                      area_spad_q;

  // access phase
  logic                                           apb_capture;
  logic                                           apb_write;
  // only the index bits are read, because the rest is decoded in the setup phase
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [APB_ADDR_W-1:0]                      addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           write_blocked;
  logic                                           size_bad;
  logic                                           write_error;
  logic                                           write_ok;
  logic                                           access_error;
  logic                                           addr_error_q;
  logic     [APB_DATA_W-1:0]                      read_data;

  gdv_apb_access #(
      .ADDR_W(APB_ADDR_W)
  ) u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pready    (apb_pready),
      .apb_prdata    (apb_prdata),
      .apb_pslverr   (apb_pslverr),
      .apb_regs_setup(apb_capture),
      .apb_regs_addr (addr_q),
      .apb_regs_write(apb_write),
      .regs_apb_rdata(read_data),
      .regs_apb_error(access_error)
  );

  // window and scratchpad indices are plain address bits
  assign area_window_q     = addr_q[WIN_OFF_W+:WIN_W];
  assign area_out_window_q = addr_q[OUT_OFF_W+:OUT_WIN_W];
  assign area_spad_q       = addr_q[REG_WORD_LSB+:SPAD_IDX_W];

  // window registers are locked while the window is enabled or still has traffic in flight
  always_comb begin
    write_blocked = 1'b0;
    if (area_q == AREA_WIN) begin
      write_blocked = win_en_q[area_host_q][area_window_q] || ingress_regs_win_busy[area_host_q][area_window_q];
    end else if (area_q == AREA_OUT_WIN) begin
      write_blocked = out_en_q[area_host_q][area_out_window_q];
    end
  end

  // a size outside the window's range is refused rather than clamped
  always_comb begin
    size_bad = 1'b0;
    if ((area_q == AREA_WIN) && (field_q == FIELD_SIZE)) begin
      size_bad = (apb_pwdata[AREG_SIZE_W-1:0] < WIN_SIZE_MIN) || (apb_pwdata[AREG_SIZE_W-1:0] > WIN_SIZE_MAX);
    end else if ((area_q == AREA_OUT_WIN) && (field_q == FIELD_SIZE)) begin
      size_bad = (apb_pwdata[AREG_SIZE_W-1:0] < WIN_SIZE_MIN) || (apb_pwdata[AREG_SIZE_W-1:0] > OUT_SIZE_MAX);
    end
  end

  assign write_error = addr_error_q || (apb_pstrb != '1) || write_blocked || size_bad;
  assign write_ok = apb_write && !write_error;
  assign access_error = apb_write ? write_error : addr_error_q;

  // write strobes
  logic                       write_drr;
  logic                       write_out_miss;
  logic                       write_win;
  logic                       write_host_ctrl;
  logic                       write_out_win;
  logic                       write_out_ctrl;
  logic      [APB_DATA_W-1:0] wdata;
  logic      [ LO_PAGE_W-1:0] wdata_page;
  win_attr_t                  wdata_attr;
  logic                       unused_attr;

  assign wdata = apb_pwdata;
  assign wdata_page = wdata[APB_DATA_W-1:WIN_PAGE_LSB];
  assign wdata_attr = wdata;
  assign unused_attr = ^{wdata_attr.reserved_31_11, wdata_attr.reserved_7_6, wdata_attr.reserved_3};
  assign write_drr = write_ok && (area_q == AREA_DRR);
  assign write_out_miss = write_ok && (area_q == AREA_OUT_MISS);
  assign write_win = write_ok && (area_q == AREA_WIN);
  assign write_host_ctrl = write_ok && (area_q == AREA_HOST_CTRL);
  assign write_out_win = write_ok && (area_q == AREA_OUT_WIN);
  assign write_out_ctrl = write_ok && (area_q == AREA_OUT_CTRL);

  assign apb_spad_wr_valid = write_ok && (area_q == AREA_SPAD);
  assign apb_spad_wr_index = area_spad_q;
  assign apb_spad_wr_data = wdata;

  // inbound windows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= {(NUM_HOSTS * NUM_WINDOWS) {WIN_RESET}};
    end else if (write_win) begin
      case (field_q)
        FIELD_BASE_LO: win_q[area_host_q][area_window_q].base[LO_PAGE_W-1:0] <= wdata_page;
        FIELD_BASE_HI: win_q[area_host_q][area_window_q].base[IN_PAGE_W-1:LO_PAGE_W] <= wdata;
        FIELD_SIZE: win_q[area_host_q][area_window_q].size <= wdata[AREG_SIZE_W-1:0];
        FIELD_XLAT_LO: win_q[area_host_q][area_window_q].xlat[LO_PAGE_W-1:0] <= wdata_page;
        FIELD_XLAT_HI: win_q[area_host_q][area_window_q].xlat[XLAT_PAGE_W-1:LO_PAGE_W] <= wdata[XLAT_HI_W-1:0];
        default: begin
          win_q[area_host_q][area_window_q].rd         <= wdata_attr.read;
          win_q[area_host_q][area_window_q].wr         <= wdata_attr.write;
          win_q[area_host_q][area_window_q].persistent <= wdata_attr.persistent;
          win_q[area_host_q][area_window_q].group      <= wdata_attr.group;
          win_q[area_host_q][area_window_q].bar        <= wdata_attr.bar;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_en_q <= '0;
    end else if (write_host_ctrl && (field_q == FIELD_SET_EN)) begin
      win_en_q[area_host_q] <= win_en_q[area_host_q] | wdata[NUM_WINDOWS-1:0];
    end else if (write_host_ctrl && (field_q == FIELD_CLR_EN)) begin
      win_en_q[area_host_q] <= win_en_q[area_host_q] & ~wdata[NUM_WINDOWS-1:0];
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        regs_ingress_win_cfg[h][w].en   = win_en_q[h][w];
        regs_ingress_win_cfg[h][w].base = win_q[h][w].base;
        for (int b = 0; b < IN_PAGE_W; b++) begin
          regs_ingress_win_cfg[h][w].mask[b+WIN_PAGE_LSB] = (b + WIN_PAGE_LSB < 32'(win_q[h][w].size));
        end
        regs_ingress_win_cfg[h][w].xlat = win_q[h][w].xlat;
        regs_ingress_win_cfg[h][w].rd = win_q[h][w].rd;
        regs_ingress_win_cfg[h][w].wr = win_q[h][w].wr;
        regs_ingress_win_cfg[h][w].persistent = win_q[h][w].persistent;
        regs_ingress_win_cfg[h][w].group = win_q[h][w].group[GROUP_W-1:0];
        regs_ingress_win_cfg[h][w].bar = win_q[h][w].bar;
      end
    end
  end

  // outbound windows
  logic [OUT_PAGE_W-1:0] size_mask;

  always_comb begin
    for (int b = 0; b < OUT_PAGE_W; b++) begin
      size_mask[b] = (b + WIN_PAGE_LSB < 32'(wdata[AREG_SIZE_W-1:0]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= {(NUM_HOSTS * NUM_OUT_WINDOWS) {OUT_RESET}};
    end else if (write_out_win) begin
      case (field_q)
        FIELD_BASE_LO: out_q[area_host_q][area_out_window_q].base[LO_PAGE_W-1:0] <= wdata_page;
        FIELD_BASE_HI: out_q[area_host_q][area_out_window_q].base[OUT_PAGE_W-1:LO_PAGE_W] <= wdata[OUT_HI_W-1:0];
        FIELD_SIZE: out_q[area_host_q][area_out_window_q].mask <= size_mask;
        FIELD_XLAT_LO: out_q[area_host_q][area_out_window_q].xlat[LO_PAGE_W-1:0] <= wdata_page;
        default: out_q[area_host_q][area_out_window_q].xlat[IN_PAGE_W-1:LO_PAGE_W] <= wdata;
      endcase
    end
  end

  // a host error disables the window, and wins over a same-cycle enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_en_q    <= '0;
      out_fault_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        logic [NUM_OUT_WINDOWS-1:0] en_set;
        logic [NUM_OUT_WINDOWS-1:0] en_clr;
        logic [NUM_OUT_WINDOWS-1:0] fault_clr;
        en_set    = '0;
        en_clr    = '0;
        fault_clr = '0;
        if (write_out_ctrl && (area_host_q == HOST_W'(h))) begin
          if (field_q == FIELD_SET_EN) begin
            en_set = wdata[NUM_OUT_WINDOWS-1:0];
          end
          if (field_q == FIELD_CLR_EN) begin
            en_clr = wdata[NUM_OUT_WINDOWS-1:0];
          end
          if (field_q == FIELD_OUT_FAULT) begin
            fault_clr = wdata[NUM_OUT_WINDOWS-1:0];
          end
        end
        out_en_q[h] <= ((out_en_q[h] | en_set) & ~en_clr) & ~outbound_regs_win_fault[h];
        out_fault_q[h] <= (out_fault_q[h] & ~fault_clr) | outbound_regs_win_fault[h];
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int w = 0; w < NUM_OUT_WINDOWS; w++) begin
        regs_outbound_win_cfg[h][w].en   = out_en_q[h][w];
        regs_outbound_win_cfg[h][w].base = out_q[h][w].base;
        regs_outbound_win_cfg[h][w].mask = out_q[h][w].mask;
        regs_outbound_win_cfg[h][w].xlat = out_q[h][w].xlat;
      end
    end
  end

  // scheduler weights, zero acts as one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q <= {NUM_HOSTS{DRR_WEIGHT_W'(1)}};
    end else if (write_drr) begin
      weight_q[area_host_q] <= wdata[DRR_WEIGHT_W-1:0];
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      regs_sched_weight[h] = (weight_q[h] == '0) ? DRR_WEIGHT_W'(1) : weight_q[h];
    end
  end

  // outbound miss, address of the first miss since the last clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_miss_q      <= 1'b0;
      out_miss_addr_q <= '0;
    end else begin
      out_miss_q <= outbound_regs_miss || (out_miss_q && !(write_out_miss && wdata[0]));
      if (outbound_regs_miss && (!out_miss_q || (write_out_miss && wdata[0]))) begin
        out_miss_addr_q <= outbound_regs_miss_addr;
      end
    end
  end

  // saturating event counters, one cycle behind their events
  logic [NUM_HOSTS-1:0] fault_push_q;
  logic [NUM_HOSTS-1:0] fault_drop_q;
  logic [NUM_HOSTS-1:0] mem_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_push_q <= '0;
      fault_drop_q <= '0;
      mem_err_q    <= '0;
    end else begin
      fault_push_q <= ingress_regs_fault_push;
      fault_drop_q <= ingress_regs_fault_drop;
      mem_err_q    <= tracker_regs_err_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_cnt_q      <= '0;
      fault_drop_cnt_q <= '0;
      mem_err_cnt_q    <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (fault_push_q[h] && (fault_cnt_q[h] != '1)) begin
          fault_cnt_q[h] <= fault_cnt_q[h] + 1'b1;
        end
        if (fault_drop_q[h] && (fault_drop_cnt_q[h] != '1)) begin
          fault_drop_cnt_q[h] <= fault_drop_cnt_q[h] + 1'b1;
        end
        if (mem_err_q[h] && (mem_err_cnt_q[h] != '1)) begin
          mem_err_cnt_q[h] <= mem_err_cnt_q[h] + 1'b1;
        end
      end
    end
  end

  // read data, taken in the first access cycle
  win_reg_t  win_sel;
  win_attr_t win_sel_attr;
  out_reg_t  out_sel;

  assign win_sel = win_q[area_host_q][area_window_q];
  assign out_sel = out_q[area_host_q][area_out_window_q];

  always_comb begin
    win_sel_attr            = '0;
    win_sel_attr.read       = win_sel.rd;
    win_sel_attr.write      = win_sel.wr;
    win_sel_attr.persistent = win_sel.persistent;
    win_sel_attr.group      = win_sel.group;
    win_sel_attr.bar        = win_sel.bar;
  end

  // size back from the top of the mask
  logic [OUT_PAGE_W:0] out_sel_mask;
  logic [AREG_SIZE_W-1:0] out_sel_size;

  assign out_sel_mask = {1'b0, out_sel.mask};

  always_comb begin
    out_sel_size = '0;
    for (int b = 0; b < OUT_PAGE_W; b++) begin
      if (out_sel_mask[b] && !out_sel_mask[b+1]) begin
        out_sel_size = out_sel_size | AREG_SIZE_W'(b + WIN_PAGE_LSB + 1);
      end
    end
    if (!out_sel_mask[0]) begin
      out_sel_size = WIN_SIZE_MIN;
    end
  end

  always_comb begin
    read_data = '0;
    case (area_q)
      AREA_ID: read_data = BLOCK_ID;
      AREA_LINK: read_data = APB_DATA_W'(host_link_up);
      AREA_DRR: read_data = APB_DATA_W'(weight_q[area_host_q]);
      AREA_OUT_MISS: read_data = APB_DATA_W'(out_miss_q);
      AREA_MISS_LO: read_data = out_miss_addr_q[APB_DATA_W-1:0];
      AREA_MISS_HI: read_data = APB_DATA_W'(out_miss_addr_q[FW_ADDR_W-1:APB_DATA_W]);
      AREA_SPAD: read_data = spad_apb_data[area_spad_q];
      AREA_WIN: begin
        case (field_q)
          FIELD_BASE_LO: read_data = {win_sel.base[LO_PAGE_W-1:0], WIN_PAGE_LSB'(0)};
          FIELD_BASE_HI: read_data = win_sel.base[IN_PAGE_W-1:LO_PAGE_W];
          FIELD_SIZE: read_data = APB_DATA_W'(win_sel.size);
          FIELD_XLAT_LO: read_data = {win_sel.xlat[LO_PAGE_W-1:0], WIN_PAGE_LSB'(0)};
          FIELD_XLAT_HI: read_data = APB_DATA_W'(win_sel.xlat[XLAT_PAGE_W-1:LO_PAGE_W]);
          default: read_data = win_sel_attr;
        endcase
      end
      AREA_HOST_CTRL: begin
        case (field_q)
          FIELD_EN: read_data = APB_DATA_W'(win_en_q[area_host_q]);
          FIELD_BUSY: read_data = APB_DATA_W'(ingress_regs_win_busy[area_host_q]);
          FIELD_FAULT_CNT: read_data = fault_cnt_q[area_host_q];
          FIELD_FAULT_DROP_CNT: read_data = fault_drop_cnt_q[area_host_q];
          FIELD_MEM_ERR_CNT: read_data = mem_err_cnt_q[area_host_q];
          default: read_data = '0;
        endcase
      end
      AREA_OUT_WIN: begin
        case (field_q)
          FIELD_BASE_LO: read_data = {out_sel.base[LO_PAGE_W-1:0], WIN_PAGE_LSB'(0)};
          FIELD_BASE_HI: read_data = APB_DATA_W'(out_sel.base[OUT_PAGE_W-1:LO_PAGE_W]);
          FIELD_SIZE: read_data = APB_DATA_W'(out_sel_size);
          FIELD_XLAT_LO: read_data = {out_sel.xlat[LO_PAGE_W-1:0], WIN_PAGE_LSB'(0)};
          default: read_data = out_sel.xlat[IN_PAGE_W-1:LO_PAGE_W];
        endcase
      end
      AREA_OUT_CTRL: begin
        case (field_q)
          FIELD_EN: read_data = APB_DATA_W'(out_en_q[area_host_q]);
          FIELD_OUT_FAULT: read_data = APB_DATA_W'(out_fault_q[area_host_q]);
          default: read_data = '0;
        endcase
      end
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_error_q <= 1'b0;
      area_q       <= AREA_NONE;
      field_q      <= FIELD_NONE;
      area_host_q  <= '0;
    end else if (apb_capture) begin
      addr_error_q <= (area == AREA_NONE);
      area_q       <= area;
      field_q      <= field;
      area_host_q  <= area_host;
    end
  end

endmodule
