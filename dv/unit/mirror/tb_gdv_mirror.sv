module tb_gdv_mirror;
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;

  localparam int unsigned IDS = MIRROR_IDS;
  localparam int unsigned BLOCKS = 8;
  localparam int unsigned PHASE_CYCLES = 800;
  localparam int unsigned DRAIN_LIMIT = 20_000;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned PER_MILLE = 1000;
  localparam logic [MIRROR_BASE_W-1:0] BASE = 12'h6C1;

  // the fabric answers SLVERR to every write with this address bit set
  localparam int unsigned FAIL_BIT = 40;

  typedef struct {
    logic [MEM_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic                  persistent;
    int unsigned           serial;
  } write_t;

  typedef struct {
    logic [MEM_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } read_t;

  typedef struct {
    logic [MEM_ID_W-1:0]   id;
    logic [AXI_RESP_W-1:0] resp;
    int unsigned           due;
  } b_t;

  typedef struct {
    logic [MEM_DATA_W-1:0] data;
    logic [MEM_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  // dut ports
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b1;
  logic                         bmem_awvalid = 1'b0;
  logic                         bmem_awready;
  logic [         MEM_ID_W-1:0] bmem_awid = '0;
  logic [       MEM_ADDR_W-1:0] bmem_awaddr = '0;
  logic [        AXI_LEN_W-1:0] bmem_awlen = '0;
  logic [       AXI_SIZE_W-1:0] bmem_awsize = '0;
  logic [      AXI_BURST_W-1:0] bmem_awburst = '0;
  logic                         bmem_awuser = 1'b0;
  logic                         bmem_wvalid = 1'b0;
  logic                         bmem_wready;
  logic [       MEM_DATA_W-1:0] bmem_wdata = '0;
  logic [       MEM_STRB_W-1:0] bmem_wstrb = '0;
  logic                         bmem_wlast = 1'b0;
  logic                         bmem_bvalid;
  logic                         bmem_bready = 1'b0;
  logic [         MEM_ID_W-1:0] bmem_bid;
  logic [       AXI_RESP_W-1:0] bmem_bresp;
  logic                         bmem_arvalid = 1'b0;
  logic                         bmem_arready;
  logic [         MEM_ID_W-1:0] bmem_arid = '0;
  logic [       MEM_ADDR_W-1:0] bmem_araddr = '0;
  logic [        AXI_LEN_W-1:0] bmem_arlen = '0;
  logic [       AXI_SIZE_W-1:0] bmem_arsize = '0;
  logic [      AXI_BURST_W-1:0] bmem_arburst = '0;
  logic                         bmem_rvalid;
  logic                         bmem_rready = 1'b0;
  logic [         MEM_ID_W-1:0] bmem_rid;
  logic [       MEM_DATA_W-1:0] bmem_rdata;
  logic [       AXI_RESP_W-1:0] bmem_rresp;
  logic                         bmem_rlast;
  logic                         mem_awvalid;
  logic                         mem_awready = 1'b0;
  logic [         MEM_ID_W-1:0] mem_awid;
  logic [       MEM_ADDR_W-1:0] mem_awaddr;
  logic [        AXI_LEN_W-1:0] mem_awlen;
  logic [       AXI_SIZE_W-1:0] mem_awsize;
  logic [      AXI_BURST_W-1:0] mem_awburst;
  logic                         mem_awuser;
  logic                         mem_wvalid;
  logic                         mem_wready = 1'b0;
  logic [       MEM_DATA_W-1:0] mem_wdata;
  logic [       MEM_STRB_W-1:0] mem_wstrb;
  logic                         mem_wlast;
  logic                         mem_bvalid = 1'b0;
  logic                         mem_bready;
  logic [         MEM_ID_W-1:0] mem_bid = '0;
  logic [       AXI_RESP_W-1:0] mem_bresp = '0;
  logic                         mem_arvalid;
  logic                         mem_arready = 1'b0;
  logic [         MEM_ID_W-1:0] mem_arid;
  logic [       MEM_ADDR_W-1:0] mem_araddr;
  logic [        AXI_LEN_W-1:0] mem_arlen;
  logic [       AXI_SIZE_W-1:0] mem_arsize;
  logic [      AXI_BURST_W-1:0] mem_arburst;
  logic                         mem_rvalid = 1'b0;
  logic                         mem_rready;
  logic [         MEM_ID_W-1:0] mem_rid = '0;
  logic [       MEM_DATA_W-1:0] mem_rdata = '0;
  logic [       AXI_RESP_W-1:0] mem_rresp = '0;
  logic                         mem_rlast = 1'b0;
  logic                         link_awvalid;
  logic                         link_awready = 1'b0;
  logic [        LINK_ID_W-1:0] link_awid;
  logic [      LINK_ADDR_W-1:0] link_awaddr;
  logic [        AXI_LEN_W-1:0] link_awlen;
  logic [       AXI_SIZE_W-1:0] link_awsize;
  logic [      AXI_BURST_W-1:0] link_awburst;
  logic                         link_awuser;
  logic                         link_wvalid;
  logic                         link_wready = 1'b0;
  logic [       MEM_DATA_W-1:0] link_wdata;
  logic [       MEM_STRB_W-1:0] link_wstrb;
  logic                         link_wlast;
  logic                         link_bvalid = 1'b0;
  logic                         link_bready;
  logic [        LINK_ID_W-1:0] link_bid = '0;
  logic [       AXI_RESP_W-1:0] link_bresp = '0;
  logic                         mirror_link_up = 1'b1;
  logic                         apb_psel = 1'b0;
  logic                         apb_penable = 1'b0;
  logic                         apb_pwrite = 1'b0;
  logic [MIRROR_APB_ADDR_W-1:0] apb_paddr = '0;
  logic [       APB_DATA_W-1:0] apb_pwdata = '0;
  logic [     APB_DATA_W/8-1:0] apb_pstrb = '0;
  logic [       APB_PROT_W-1:0] apb_pprot = '0;
  logic                         apb_pready;
  logic [       APB_DATA_W-1:0] apb_prdata;
  logic                         apb_pslverr;
  logic                         mirror_irq;

  always #5 clk = !clk;

  gdv_mirror u_dut (.*);

  // traffic knobs, per mille
  int unsigned aw_rate = 0;
  int unsigned ar_rate = 0;
  int unsigned persistent_rate = 500;
  int unsigned fail_rate = 100;
  int unsigned bready_rate = 500;
  int unsigned fabric_ready_rate = 800;
  int unsigned link_ready_rate = 800;

  // bridge side: writes to present, and what each id is owed
  write_t      aw_queue         [      $];
  write_t      w_queue          [      $];
  int unsigned w_beat = 0;
  read_t       ar_queue         [      $];
  write_t      b_expected       [IDS] [$];
  read_t       r_expected       [IDS] [$];
  int unsigned r_beat           [IDS];
  bit          mirroring = 1'b0;

  // fabric and link: AWs in the order each side must see them, W beats in that order, B by id
  write_t      fabric_expected  [IDS] [$];
  write_t      link_expected    [IDS] [$];
  write_t      fabric_w_order   [      $];
  write_t      link_w_order     [      $];
  int unsigned fabric_w_beat = 0;
  int unsigned link_w_beat = 0;
  beat_t       fabric_beats     [      $];
  beat_t       link_beats       [      $];
  bit          fabric_b_taken = 1'b0;
  bit          fabric_r_taken = 1'b0;
  bit          link_b_taken = 1'b0;
  b_t          fabric_b         [      $];
  b_t          link_b           [      $];
  read_t       fabric_reads     [      $];
  int unsigned fabric_r_beat = 0;
  int unsigned fabric_r_due = 0;

  int unsigned cycle = 0;
  int unsigned serial = 0;
  int unsigned errors = 0;
  int unsigned reset_left = 0;
  bit          first_after_reset = 1'b0;

  // what the run reached
  int unsigned writes_answered = 0;
  int unsigned mirrored = 0;
  int unsigned fabric_errors = 0;
  int unsigned reads_done = 0;
  int unsigned b_waits = 0;
  int unsigned resets = 0;
  int unsigned early_accesses = 0;

  function automatic bit chance(int unsigned rate);
    return $urandom_range(PER_MILLE - 1) < rate;
  endfunction

  function automatic logic [MEM_DATA_W-1:0] write_data(int unsigned write_serial, int unsigned beat);
    return {(MEM_DATA_W / 32) {32'(write_serial * 16 + beat)}};
  endfunction

  function automatic logic [MEM_DATA_W-1:0] read_data(logic [MEM_ADDR_W-1:0] addr, int unsigned beat);
    return {(MEM_DATA_W / 64) {64'(addr) + 64'(beat)}};
  endfunction

  function automatic logic [AXI_RESP_W-1:0] fabric_resp(logic [MEM_ADDR_W-1:0] addr);
    return addr[FAIL_BIT] ? RESP_SLVERR : RESP_OKAY;
  endfunction

  task automatic report_error(string what);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // one write of up to four beats inside one 256-byte block
  function automatic write_t new_write();
    write_t      write;
    int unsigned first;
    first = $urandom_range(3);
    write.id = MEM_ID_W'($urandom_range(IDS - 1));
    write.len = AXI_LEN_W'($urandom_range(3 - first));
    write.addr = MEM_ADDR_W'(32'h4000 + $urandom_range(BLOCKS - 1)) << BLOCK_LSB | MEM_ADDR_W'(first * 64);
    write.addr[FAIL_BIT] = chance(fail_rate);
    write.persistent = chance(persistent_rate);
    write.serial = serial++;
    return write;
  endfunction

  function automatic read_t new_read();
    read_t       read;
    int unsigned first;
    first = $urandom_range(3);
    read.id = MEM_ID_W'($urandom_range(IDS - 1));
    read.len = AXI_LEN_W'($urandom_range(3 - first));
    read.addr = MEM_ADDR_W'(32'h8000 + $urandom_range(BLOCKS - 1)) << BLOCK_LSB | MEM_ADDR_W'(first * 64);
    return read;
  endfunction

  function automatic void add_write();
    write_t write;
    write = new_write();
    aw_queue.push_back(write);
    w_queue.push_back(write);
  endfunction

  function automatic bit idle();
    bit empty;
    empty = (aw_queue.size() == 0) && (w_queue.size() == 0) && (ar_queue.size() == 0) && (fabric_b.size() == 0)
            && (link_b.size() == 0) && (fabric_reads.size() == 0) && (fabric_w_order.size() == 0)
            && (link_w_order.size() == 0) && (fabric_beats.size() == 0) && (link_beats.size() == 0)
            && !mem_bvalid && !mem_rvalid && !link_bvalid;
    for (int unsigned k = 0; k < IDS; k++) begin
      empty = empty && (b_expected[k].size() == 0) && (r_expected[k].size() == 0)
              && (fabric_expected[k].size() == 0) && (link_expected[k].size() == 0);
    end
    return empty;
  endfunction

  // a reset forgets everything in flight on every side, as the fabric and the link share it
  function automatic void forget();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    fabric_w_order.delete();
    link_w_order.delete();
    fabric_beats.delete();
    link_beats.delete();
    fabric_b.delete();
    link_b.delete();
    fabric_reads.delete();
    for (int unsigned k = 0; k < IDS; k++) begin
      b_expected[k].delete();
      r_expected[k].delete();
      fabric_expected[k].delete();
      link_expected[k].delete();
      r_beat[k] = 0;
    end
    w_beat = 0;
    fabric_w_beat = 0;
    link_w_beat = 0;
    fabric_r_beat = 0;
    mirroring = 1'b0;
  endfunction

  // inputs of the coming cycle, set at the falling edge
  task automatic drive();
    int unsigned due_b;

    if (reset_left != 0) begin
      bmem_awvalid = 1'b0;
      bmem_wvalid = 1'b0;
      bmem_arvalid = 1'b0;
      bmem_bready = 1'b0;
      bmem_rready = 1'b0;
      mem_awready = 1'b0;
      mem_wready = 1'b0;
      mem_bvalid = 1'b0;
      mem_arready = 1'b0;
      mem_rvalid = 1'b0;
      link_awready = 1'b0;
      link_wready = 1'b0;
      link_bvalid = 1'b0;
      forget();
      reset_left--;
      rst_n = reset_left == 0;
      first_after_reset = reset_left == 0;
      return;
    end

    // a write and a read presented in the first cycle after the release
    if (first_after_reset) begin
      first_after_reset = 1'b0;
      resets++;
      add_write();
      ar_queue.push_back(new_read());
      early_accesses++;
    end else begin
      if (chance(aw_rate)) add_write();
      if (chance(ar_rate)) ar_queue.push_back(new_read());
    end

    // bridge side; the bridge's rready is high out of reset
    bmem_awvalid = aw_queue.size() != 0;
    if (bmem_awvalid) begin
      bmem_awid    = aw_queue[0].id;
      bmem_awaddr  = aw_queue[0].addr;
      bmem_awlen   = aw_queue[0].len;
      bmem_awsize  = AXI_SIZE_W'(6);
      bmem_awburst = AXI_BURST_INCR;
      bmem_awuser  = aw_queue[0].persistent;
    end
    bmem_wvalid = w_queue.size() != 0;
    if (bmem_wvalid) begin
      bmem_wdata = write_data(w_queue[0].serial, w_beat);
      bmem_wstrb = '1;
      bmem_wlast = w_beat == int'(w_queue[0].len);
    end
    bmem_arvalid = ar_queue.size() != 0;
    if (bmem_arvalid) begin
      bmem_arid    = ar_queue[0].id;
      bmem_araddr  = ar_queue[0].addr;
      bmem_arlen   = ar_queue[0].len;
      bmem_arsize  = AXI_SIZE_W'(6);
      bmem_arburst = AXI_BURST_INCR;
    end
    bmem_bready = chance(bready_rate);
    bmem_rready = 1'b1;

    // responses handshaken at the last edge make room for the next
    if (fabric_b_taken) mem_bvalid = 1'b0;
    if (fabric_r_taken) mem_rvalid = 1'b0;
    if (link_b_taken) link_bvalid = 1'b0;

    // fabric
    mem_awready = chance(fabric_ready_rate);
    mem_wready  = chance(fabric_ready_rate);
    mem_arready = chance(fabric_ready_rate);
    if (!mem_bvalid) begin
      due_b = fabric_b.size();
      for (int unsigned i = 0; i < fabric_b.size(); i++) begin
        if ((due_b == fabric_b.size()) && (fabric_b[i].due <= cycle)) due_b = i;
      end
      if (due_b != fabric_b.size()) begin
        mem_bvalid = 1'b1;
        mem_bid = fabric_b[due_b].id;
        mem_bresp = fabric_b[due_b].resp;
        fabric_b.delete(due_b);
      end
    end
    if (!mem_rvalid && (fabric_reads.size() != 0) && (fabric_r_due <= cycle)) begin
      mem_rvalid = 1'b1;
      mem_rid    = fabric_reads[0].id;
      mem_rdata  = read_data(fabric_reads[0].addr, fabric_r_beat);
      mem_rresp  = RESP_OKAY;
      mem_rlast  = fabric_r_beat == int'(fabric_reads[0].len);
    end

    // link, with mirror_link_up held high
    link_awready = chance(link_ready_rate);
    link_wready  = chance(link_ready_rate);
    if (!link_bvalid) begin
      due_b = link_b.size();
      for (int unsigned i = 0; i < link_b.size(); i++) begin
        if ((due_b == link_b.size()) && (link_b[i].due <= cycle)) due_b = i;
      end
      if (due_b != link_b.size()) begin
        link_bvalid = 1'b1;
        link_bid = LINK_ID_W'(link_b[due_b].id);
        link_bresp = link_b[due_b].resp;
        link_b.delete(due_b);
      end
    end
  endtask

  // Bs of one id leave a side in its AW order, so a later B of an id never passes an earlier one.
  function automatic int unsigned b_due(b_t queue[$], logic [MEM_ID_W-1:0] id);
    int unsigned due;
    due = cycle + $urandom_range(2, 40);
    foreach (queue[i]) begin
      if ((queue[i].id == id) && (queue[i].due >= due)) due = queue[i].due + 1;
    end
    return due;
  endfunction

  // handshakes of the coming rising edge, taken once the inputs have settled
  task automatic sample();
    write_t write;
    read_t  read;

    fabric_b_taken = 1'b0;
    fabric_r_taken = 1'b0;
    link_b_taken   = 1'b0;
    if (!rst_n) return;

    // bridge side
    if (bmem_awvalid && bmem_awready) begin
      write = aw_queue.pop_front();
      b_expected[write.id].push_back(write);
      fabric_expected[write.id].push_back(write);
      if (write.persistent && mirroring) link_expected[write.id].push_back(write);
    end
    if (bmem_wvalid && bmem_wready) begin
      if (w_beat == int'(w_queue[0].len)) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
    if (bmem_arvalid && bmem_arready) begin
      read = ar_queue.pop_front();
      r_expected[read.id].push_back(read);
    end
    if (bmem_bvalid && bmem_bready) begin
      if (b_expected[bmem_bid].size() == 0) begin
        report_error($sformatf("B of ID %0d with no write outstanding", bmem_bid));
      end else begin
        write = b_expected[bmem_bid].pop_front();
        if (bmem_bresp != fabric_resp(write.addr)) begin
          report_error($sformatf("B of write %0d to %h is %0d, expected %0d", write.serial, write.addr, bmem_bresp,
                                 fabric_resp(write.addr)));
        end
        writes_answered++;
        fabric_errors += int'(bmem_bresp != RESP_OKAY);
        mirrored += int'(write.persistent && mirroring);
      end
    end
    if (bmem_bvalid && !bmem_bready) b_waits++;
    if (bmem_rvalid) begin
      if (r_expected[bmem_rid].size() == 0) begin
        report_error($sformatf("R of ID %0d with no read outstanding", bmem_rid));
      end else begin
        read = r_expected[bmem_rid][0];
        if ((bmem_rdata != read_data(read.addr, r_beat[bmem_rid]))
            || (bmem_rlast != (r_beat[bmem_rid] == int'(read.len)))) begin
          report_error($sformatf("R beat %0d of the read of %h differs", r_beat[bmem_rid], read.addr));
        end
        if (bmem_rlast) begin
          void'(r_expected[bmem_rid].pop_front());
          r_beat[bmem_rid] = 0;
          reads_done++;
        end else begin
          r_beat[bmem_rid]++;
        end
      end
    end

    // fabric: each id's AWs in bridge order, W beats in fabric AW order
    if (mem_awvalid && mem_awready) begin
      if (fabric_expected[mem_awid].size() == 0) begin
        report_error($sformatf("fabric AW of ID %0d that the bridge never issued", mem_awid));
      end else begin
        write = fabric_expected[mem_awid].pop_front();
        if ((mem_awaddr != write.addr) || (mem_awlen != write.len) || (mem_awuser != write.persistent)
            || (mem_awsize != AXI_SIZE_W'(6)) || (mem_awburst != AXI_BURST_INCR)) begin
          report_error($sformatf("fabric AW to %h differs from the bridge's write %0d", mem_awaddr, write.serial));
        end
        fabric_w_order.push_back(write);
      end
    end
    if (mem_wvalid && mem_wready) fabric_beats.push_back('{data: mem_wdata, strb: mem_wstrb, last: mem_wlast});
    while ((fabric_beats.size() != 0) && (fabric_w_order.size() != 0)) begin
      beat_t beat;
      beat  = fabric_beats.pop_front();
      write = fabric_w_order[0];
      if ((beat.data != write_data(write.serial, fabric_w_beat)) || (beat.strb != '1)
          || (beat.last != (fabric_w_beat == int'(write.len)))) begin
        report_error($sformatf("fabric W beat %0d of write %0d differs", fabric_w_beat, write.serial));
      end
      if (beat.last) begin
        void'(fabric_w_order.pop_front());
        fabric_w_beat = 0;
        fabric_b.push_back('{id: write.id, resp: fabric_resp(write.addr), due: b_due(fabric_b, write.id)});
      end else begin
        fabric_w_beat++;
      end
    end
    fabric_b_taken = mem_bvalid && mem_bready;
    if (mem_arvalid && mem_arready) begin
      read.id = mem_arid;
      read.addr = mem_araddr;
      read.len = mem_arlen;
      if (fabric_reads.size() == 0) fabric_r_due = cycle + $urandom_range(2, 20);
      fabric_reads.push_back(read);
    end
    if (mem_rvalid && mem_rready) begin
      fabric_r_taken = 1'b1;
      if (mem_rlast) begin
        void'(fabric_reads.pop_front());
        fabric_r_beat = 0;
        fabric_r_due  = cycle + $urandom_range(1, 8);
      end else begin
        fabric_r_beat++;
      end
    end

    // link: the copy of every persistent write of SYNC at the partner address
    if (link_awvalid && link_awready) begin
      if (link_expected[link_awid[1:0]].size() == 0) begin
        report_error($sformatf("link AW of ID %0d without a mirrored write", link_awid));
      end else begin
        write = link_expected[link_awid[1:0]].pop_front();
        if ((link_awaddr != {BASE, write.addr}) || (link_awlen != write.len) || !link_awuser
            || (link_awid != LINK_ID_W'(write.id))) begin
          report_error($sformatf("link AW to %h differs from the bridge's write %0d", link_awaddr, write.serial));
        end
        link_w_order.push_back(write);
      end
    end
    if (link_wvalid && link_wready) link_beats.push_back('{data: link_wdata, strb: link_wstrb, last: link_wlast});
    while ((link_beats.size() != 0) && (link_w_order.size() != 0)) begin
      beat_t beat;
      beat  = link_beats.pop_front();
      write = link_w_order[0];
      if ((beat.data != write_data(write.serial, link_w_beat)) || (beat.strb != '1)
          || (beat.last != (link_w_beat == int'(write.len)))) begin
        report_error($sformatf("link W beat %0d of write %0d differs", link_w_beat, write.serial));
      end
      if (beat.last) begin
        void'(link_w_order.pop_front());
        link_w_beat = 0;
        link_b.push_back('{id: write.id, resp: RESP_OKAY, due: b_due(link_b, write.id)});
      end else begin
        link_w_beat++;
      end
    end
    link_b_taken = link_bvalid && link_bready;
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) begin
      @(negedge clk);
      drive();
      #1;
      sample();
      cycle++;
    end
  endtask

  task automatic drain();
    int unsigned settle = 0;
    aw_rate = 0;
    ar_rate = 0;
    while (!idle() && (settle < DRAIN_LIMIT)) begin
      run_cycles(1);
      settle++;
    end
    if (!idle()) report_error("traffic did not drain");
    run_cycles(4);
  endtask

  task automatic apb_write(logic [MIRROR_APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = addr;
    apb_pwdata = data;
    apb_pstrb  = '1;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    if (apb_pslverr) report_error($sformatf("APB write of %h refused", addr));
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // mirroring on; the engine is idle, so EN is taken and every persistent write from here on is copied
  task automatic enable();
    apb_write(MREG_BASE, APB_DATA_W'(BASE));
    apb_write(MREG_CTRL, APB_DATA_W'(1) << MCTRL_EN);
    run_cycles(2);
    mirroring = 1'b1;
  endtask

  task automatic traffic(int unsigned cycles);
    aw_rate = 400;
    ar_rate = 200;
    run_cycles(cycles);
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);

    // a falling edge before the first clock resets every flop, the reset synchronizer included
    #1 rst_n = 1'b0;

    reset_left = 4;
    run_cycles(8);

    // plain, then mirrored, with the B channel held back at random
    traffic(PHASE_CYCLES);
    drain();
    enable();
    traffic(PHASE_CYCLES);

    // reset in mirrored traffic, then mirroring again with backpressure on both sides
    reset_left = 4 + $urandom_range(3);
    run_cycles(8);
    traffic(PHASE_CYCLES / 4);
    drain();
    enable();
    fabric_ready_rate = 500;
    link_ready_rate = 300;
    traffic(PHASE_CYCLES);
    drain();

    $display("%0d writes answered (%0d mirrored, %0d fabric errors), %0d reads, %0d cycles with B held back",
             writes_answered, mirrored, fabric_errors, reads_done, b_waits);
    $display("%0d resets, %0d accesses in the first cycle after one", resets, early_accesses);
    if ((errors == 0) && (mirrored != 0) && (fabric_errors != 0) && (reads_done != 0) && (b_waits != 0)
        && (resets >= 2) && (early_accesses >= 2)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
