module tb_gdv_mirror_hazard;
  import gdv_pkg::*;
  import gdv_mirror_pkg::*;

  localparam int unsigned IDS = MIRROR_IDS;
  localparam int unsigned ID_W = MIRROR_ID_W;
  localparam int unsigned ENTRIES = MIRROR_ENTRIES;
  localparam int unsigned ENTRY_W = MIRROR_ENTRY_W;
  localparam int unsigned SLOTS = MIRROR_RING_SLOTS;
  localparam int unsigned BLOCK_W = MIRROR_BLOCK_W;
  localparam int unsigned BLOCKS = 4;
  localparam int unsigned WIDE_BLOCKS = 16;
  localparam int unsigned PHASES = 30;
  localparam int unsigned PROFILES = 6;
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int unsigned STREAM_CYCLES = 200;
  localparam int unsigned STREAM_WARMUP = 8;
  localparam int unsigned DRAIN_LIMIT = 50_000;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned PER_MILLE = 1000;

  typedef enum int {
    STATE_OFF,
    STATE_SYNC,
    STATE_BROKEN
  } state_e;

  typedef struct {
    mirror_aw_t  aw;
    int unsigned accepted;
    int unsigned serial;
  } pending_t;

  typedef struct {
    logic [BLOCK_W-1:0] block;
    logic [ID_W-1:0]    id;
    bit                 persistent;
    logic [ENTRY_W-1:0] entry;
    int unsigned        issued;
  } write_t;

  // traffic knobs of a phase, rates per mille
  typedef struct {
    int unsigned aw_rate;
    int unsigned persistent_rate;
    int unsigned blocks;
    int unsigned home_rate;
    int unsigned fork_rate;
    int unsigned ring_rate;
    int unsigned b_rate;
    int unsigned break_rate;
    int unsigned off_rate;
    int unsigned sync_rate;
    int unsigned reset_rate;
  } knobs_t;

  // dut ports
  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               bmem_awvalid = 1'b0;
  logic                               bmem_awready;
  logic          [      MEM_ID_W-1:0] bmem_awid = '0;
  logic          [    MEM_ADDR_W-1:0] bmem_awaddr = '0;
  logic          [     AXI_LEN_W-1:0] bmem_awlen = '0;
  logic          [    AXI_SIZE_W-1:0] bmem_awsize = '0;
  logic          [   AXI_BURST_W-1:0] bmem_awburst = '0;
  logic                               bmem_awuser = 1'b0;
  logic                               join_haz_sync = 1'b0;
  logic                               join_haz_broken = 1'b0;
  logic          [    MIRROR_IDS-1:0] join_haz_ring_ready = '0;
  logic                               join_haz_free_valid = 1'b0;
  logic          [MIRROR_ENTRY_W-1:0] join_haz_free_entry = '0;
  logic                               fork_haz_ready = 1'b0;
  logic                               haz_issue_valid;
  mirror_issue_t                      haz_issue;
  logic                               haz_regs_held;

  always #5 clk = !clk;

  gdv_mirror_hazard u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bmem_awvalid       (bmem_awvalid),
      .bmem_awready       (bmem_awready),
      .bmem_awid          (bmem_awid),
      .bmem_awaddr        (bmem_awaddr),
      .bmem_awlen         (bmem_awlen),
      .bmem_awsize        (bmem_awsize),
      .bmem_awburst       (bmem_awburst),
      .bmem_awuser        (bmem_awuser),
      .join_haz_sync      (join_haz_sync),
      .join_haz_broken    (join_haz_broken),
      .join_haz_ring_ready(join_haz_ring_ready),
      .join_haz_free_valid(join_haz_free_valid),
      .join_haz_free_entry(join_haz_free_entry),
      .fork_haz_ready     (fork_haz_ready),
      .haz_issue_valid    (haz_issue_valid),
      .haz_issue          (haz_issue),
      .haz_regs_held      (haz_regs_held)
  );

  // testbench state
  knobs_t                    knobs;
  logic        [BLOCK_W-1:0] block_set               [WIDE_BLOCKS];
  int unsigned               errors = 0;
  int unsigned               cycle = 0;
  int unsigned               serial = 0;
  bit                        first_cycle = 1'b1;
  bit                        aw_taken = 1'b0;
  int unsigned               reset_left = 0;
  bit                        release_next = 1'b0;

  // completion side, driven in the second half of each cycle
  state_e                    state = STATE_OFF;
  bit                        break_now = 1'b0;
  bit                        enter_off = 1'b0;
  bit                        enter_sync = 1'b0;
  bit                        b_valid = 1'b0;
  int                        b_request = -1;
  mirror_aw_t                aw_script               [          $];
  int unsigned               b_id = 0;
  int unsigned               ring_count              [        IDS];

  // reference: writes accepted and not yet out of the check, and writes out of the check whose B has not yet gone
  // to the bridge, per ID in order
  pending_t                  pending                 [          $];
  write_t                    outstanding             [        IDS] [$];
  write_t                    last_freed;
  int unsigned               last_freed_cycle = 0;
  bit                        last_freed_valid = 1'b0;
  bit                        held_before = 1'b0;
  int unsigned               held_serial = 0;
  int unsigned               last_issue_cycle = 0;

  // what the run reached
  int unsigned               issues = 0;
  int unsigned               mirrored = 0;
  int unsigned               broken = 0;
  int unsigned               plain = 0;
  int unsigned               held_cycles = 0;
  int unsigned               forward_holds = 0;
  int unsigned               free_releases = 0;
  int unsigned               state_releases = 0;
  int unsigned               free_in_compare = 0;
  int unsigned               table_full = 0;
  int unsigned               last_entry_swaps = 0;
  int unsigned               resets = 0;
  int unsigned               aw_count = 0;

  function automatic logic [ID_W-1:0] id_of(input mirror_aw_t aw);
    return aw.id[ID_W-1:0];
  endfunction

  function automatic logic [BLOCK_W-1:0] block_of(input mirror_aw_t aw);
    return aw.addr[MEM_ADDR_W-1:BLOCK_LSB];
  endfunction

  function automatic bit chance(input int unsigned rate);
    return $urandom_range(PER_MILLE - 1) < rate;
  endfunction

  function automatic void report_error(input string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic mirror_kind_e expected_kind(input mirror_aw_t aw);
    if (aw.persistent && join_haz_sync) return KIND_MIRRORED;
    if (aw.persistent && join_haz_broken) return KIND_BROKEN;
    return KIND_PLAIN;
  endfunction

  function automatic void model_reset();
    pending.delete();
    for (int unsigned k = 0; k < IDS; k++) begin
      outstanding[k].delete();
      ring_count[k] = 0;
    end
    state            = STATE_OFF;
    first_cycle      = 1'b1;
    aw_taken         = 1'b0;
    held_before      = 1'b0;
    last_freed_valid = 1'b0;
  endfunction

  // One cycle of the reference. A write that leaves the check in cycle e is outstanding from e + 1, and one whose
  // B goes to the bridge in cycle f is outstanding up to and including f. The write at the head of the pending list
  // is in stage 2 from two cycles after its handshake and one after its predecessor left.
  function automatic void model_cycle();
    bit                        in_stage2;
    bit                        entering;
    pending_t                  head;
    logic        [   ID_W-1:0] head_id;
    logic        [BLOCK_W-1:0] head_block;
    bit                        overlap;
    int unsigned               newest;
    int unsigned               busy;
    bit                        expect_held;
    bit                        expect_issue;
    write_t                    leaving;

    in_stage2 = (pending.size() != 0) && (pending[0].accepted + 2 <= cycle);
    head = in_stage2 ? pending[0] : '{aw: '0, accepted: 0, serial: 0};
    head_id = id_of(head.aw);
    head_block = block_of(head.aw);
    entering = in_stage2 && (cycle == ((head.accepted + 2 > last_issue_cycle + 1) ? head.accepted + 2 :
                                                                                    last_issue_cycle + 1));

    overlap = 1'b0;
    newest = 0;
    busy = 0;
    foreach (outstanding[k, j]) begin
      if (outstanding[k][j].persistent) begin
        busy++;
        if (in_stage2 && (outstanding[k][j].id != head_id) && (outstanding[k][j].block == head_block)) begin
          overlap = 1'b1;
          if (outstanding[k][j].issued > newest) newest = outstanding[k][j].issued;
        end
      end
    end

    expect_held = in_stage2 && head.aw.persistent && join_haz_sync && overlap;
    expect_issue = in_stage2 && !expect_held && fork_haz_ready && join_haz_ring_ready[head_id]
                   && (!head.aw.persistent || (busy < ENTRIES));

    if (first_cycle && bmem_awready) report_error("AW ready in the first cycle after reset");
    if (haz_issue_valid !== expect_issue) begin
      report_error($sformatf(
                   "issue %b, expected %b (id %0d block %h persistent %b sync %b overlap %b busy %0d)",
                   haz_issue_valid,
                   expect_issue,
                   head_id,
                   head_block,
                   head.aw.persistent,
                   join_haz_sync,
                   overlap,
                   busy
                   ));
    end
    if (haz_regs_held !== expect_held) report_error($sformatf("held %b, expected %b", haz_regs_held, expect_held));

    // cases reached
    if (expect_held) held_cycles++;
    if (expect_held && (newest + 1 == cycle)) forward_holds++;
    if (in_stage2 && head.aw.persistent && (busy == ENTRIES)) table_full++;
    if (haz_issue_valid && in_stage2 && head.aw.persistent && (busy == ENTRIES - 1) && b_valid
        && outstanding[b_id][0].persistent) begin
      last_entry_swaps++;
    end
    if (held_before && in_stage2 && (head.serial == held_serial)) begin
      if (join_haz_sync && !overlap) free_releases++;
      if (!join_haz_sync && overlap && haz_issue_valid) state_releases++;
    end
    if (entering && head.aw.persistent && last_freed_valid && (last_freed_cycle + 1 == cycle)
        && last_freed.persistent && (last_freed.id != head_id) && (last_freed.block == head_block)) begin
      free_in_compare++;
    end
    held_before = expect_held;
    held_serial = head.serial;

    // the write leaves
    if (haz_issue_valid && in_stage2) begin
      if (haz_issue.aw !== head.aw) begin
        report_error($sformatf("issued %h, expected %h in AW order", haz_issue.aw, head.aw));
      end
      if (haz_issue.kind !== expected_kind(head.aw)) begin
        report_error($sformatf("kind %s, expected %s", haz_issue.kind.name(), expected_kind(head.aw).name()));
      end
      if (haz_issue.kind == KIND_MIRRORED && overlap) begin
        report_error("mirrored write left over an outstanding persistent write of another ID to its block");
      end
      if (head.aw.persistent) begin
        foreach (outstanding[k, j]) begin
          if (outstanding[k][j].persistent && (outstanding[k][j].entry == haz_issue.entry)) begin
            report_error($sformatf("entry %0d given to a second outstanding write", haz_issue.entry));
          end
        end
      end
      leaving = '{
          block: head_block,
          id: head_id,
          persistent: head.aw.persistent,
          entry: haz_issue.entry,
          issued: cycle
      };
      outstanding[head_id].push_back(leaving);
      ring_count[head_id]++;
      void'(pending.pop_front());
      last_issue_cycle = cycle;
      issues++;
      case (haz_issue.kind)
        KIND_MIRRORED: mirrored++;
        KIND_BROKEN: broken++;
        default: plain++;
      endcase
    end

    // B to the bridge
    last_freed_valid = 1'b0;
    if (b_valid) begin
      last_freed = outstanding[b_id].pop_front();
      last_freed_cycle = cycle;
      last_freed_valid = 1'b1;
      ring_count[b_id]--;
    end

    // bridge AW handshake
    aw_taken = bmem_awvalid && bmem_awready;
    if (aw_taken) begin
      pending.push_back('{
                        aw: '{
                            id: bmem_awid,
                            addr: bmem_awaddr,
                            len: bmem_awlen,
                            size: bmem_awsize,
                            burst: bmem_awburst,
                            persistent: bmem_awuser
                        },
                        accepted: cycle, serial: serial});
      serial++;
      aw_count++;
    end

    // state after this cycle
    if (enter_off) begin
      state = STATE_OFF;
    end else if (enter_sync) begin
      state = STATE_SYNC;
    end else if (break_now) begin
      state = STATE_BROKEN;
    end
    first_cycle = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_cycle();
    end
    cycle++;
  end

  // inputs of one cycle, driven after the falling edge
  task automatic drive_cycle();
    int unsigned candidates[$];

    @(negedge clk);
    if (reset_left != 0) begin
      rst_n               = 1'b0;
      bmem_awvalid        = 1'b0;
      join_haz_sync       = 1'b0;
      join_haz_broken     = 1'b0;
      join_haz_ring_ready = '0;
      join_haz_free_valid = 1'b0;
      fork_haz_ready      = 1'b0;
      b_valid             = 1'b0;
      break_now           = 1'b0;
      enter_off           = 1'b0;
      enter_sync          = 1'b0;
      reset_left--;
      release_next = (reset_left == 0);
      return;
    end

    // an AW waits in the first cycle after each reset
    if (release_next) begin
      rst_n        = 1'b1;
      release_next = 1'b0;
      resets++;
      new_aw();
    end else if (!bmem_awvalid || aw_taken) begin
      if (aw_script.size() != 0) begin
        present_aw(aw_script.pop_front());
      end else if (chance(knobs.aw_rate)) begin
        new_aw();
      end else begin
        bmem_awvalid = 1'b0;
      end
    end

    // state of the cycle, after any break of the cycle
    break_now = (state == STATE_SYNC) && chance(knobs.break_rate);
    enter_off = (state != STATE_OFF) && chance(knobs.off_rate);
    enter_sync = (state != STATE_SYNC) && chance(knobs.sync_rate);
    join_haz_sync = (state == STATE_SYNC) && !break_now;
    join_haz_broken = (state == STATE_BROKEN) || break_now;

    for (int unsigned k = 0; k < IDS; k++) begin
      join_haz_ring_ready[k] = (ring_count[k] < SLOTS) && chance(knobs.ring_rate);
    end
    fork_haz_ready = chance(knobs.fork_rate);

    // B to the bridge of one ID, in that ID's order
    b_valid = 1'b0;
    join_haz_free_valid = 1'b0;
    for (int unsigned k = 0; k < IDS; k++) begin
      if (outstanding[k].size() != 0) candidates.push_back(k);
    end
    if ((b_request >= 0) && (outstanding[b_request].size() != 0)) begin
      b_id    = b_request;
      b_valid = 1'b1;
    end else if ((candidates.size() != 0) && chance(knobs.b_rate)) begin
      b_id    = candidates[$urandom_range(candidates.size()-1)];
      b_valid = 1'b1;
    end
    b_request = -1;
    if (b_valid) begin
      join_haz_free_valid = outstanding[b_id][0].persistent;
      join_haz_free_entry = outstanding[b_id][0].entry;
    end

    if (chance(knobs.reset_rate)) begin
      reset_left = $urandom_range(3, 1);
    end
  endtask

  task automatic present_aw(input mirror_aw_t aw);
    bmem_awvalid = 1'b1;
    bmem_awid    = aw.id;
    bmem_awaddr  = aw.addr;
    bmem_awlen   = aw.len;
    bmem_awsize  = aw.size;
    bmem_awburst = aw.burst;
    bmem_awuser  = aw.persistent;
  endtask

  function automatic mirror_aw_t script_aw(input int unsigned id, input logic [BLOCK_W-1:0] block);
    return
    '{
        id: MEM_ID_W'(id),
        addr: {block, BLOCK_LSB'(0)},
        len: AXI_LEN_W'(3),
        size: MEM_AXI_SIZE,
        burst: AXI_BURST_INCR,
        persistent: 1'b1
    }
    ;
  endfunction

  // a block of its own for each write of the full-table case
  function automatic logic [BLOCK_W-1:0] own_block(input int unsigned index);
    return block_set[0] ^ (BLOCK_W'(index + 1) << (BLOCK_W / 4));
  endfunction

  task automatic new_aw();
    int unsigned id = $urandom_range(IDS - 1);
    int unsigned block = chance(knobs.home_rate) ? id % knobs.blocks : $urandom_range(knobs.blocks - 1);

    bmem_awvalid = 1'b1;
    bmem_awid    = MEM_ID_W'(id);
    bmem_awaddr  = {block_set[block], BLOCK_LSB'($urandom)};
    bmem_awlen   = AXI_LEN_W'($urandom_range(3));
    bmem_awsize  = MEM_AXI_SIZE;
    bmem_awburst = AXI_BURST_INCR;
    bmem_awuser  = chance(knobs.persistent_rate);
  endtask

  function automatic knobs_t phase_knobs(input int unsigned profile);
    knobs_t phase;
    case (profile)
      // one or two blocks, mostly in SYNC
      0: begin
        phase = '{
            aw_rate: 700,
            persistent_rate: 900,
            blocks: $urandom_range(2, 1),
            home_rate: 0,
            fork_rate: 800,
            ring_rate: 900,
            b_rate: 300,
            break_rate: 2,
            off_rate: 1,
            sync_rate: 50,
            reset_rate: 0
        };
      end
      // few B, so the table fills
      1: begin
        phase = '{
            aw_rate: 900,
            persistent_rate: 1000,
            blocks: BLOCKS,
            home_rate: 0,
            fork_rate: 900,
            ring_rate: 950,
            b_rate: 20,
            break_rate: 20,
            off_rate: 10,
            sync_rate: 5,
            reset_rate: 0
        };
      end
      // frequent state changes
      2: begin
        phase = '{
            aw_rate: 600,
            persistent_rate: 800,
            blocks: 2,
            home_rate: 0,
            fork_rate: 500,
            ring_rate: 700,
            b_rate: 400,
            break_rate: 50,
            off_rate: 20,
            sync_rate: 100,
            reset_rate: 1
        };
      end
      // more blocks in SYNC with few B, so the table fills with entries that matter
      3: begin
        phase = '{
            aw_rate: 800,
            persistent_rate: 1000,
            blocks: WIDE_BLOCKS,
            home_rate: 0,
            fork_rate: 900,
            ring_rate: 950,
            b_rate: 60,
            break_rate: 1,
            off_rate: 0,
            sync_rate: 100,
            reset_rate: 0
        };
      end
      // each ID mostly on its own block, so the table fills in SYNC
      4: begin
        phase = '{
            aw_rate: 800,
            persistent_rate: 1000,
            blocks: BLOCKS,
            home_rate: 950,
            fork_rate: 900,
            ring_rate: 950,
            b_rate: 40,
            break_rate: 1,
            off_rate: 0,
            sync_rate: 100,
            reset_rate: 0
        };
      end
      default: begin
        phase = '{
            aw_rate: $urandom_range(PER_MILLE),
            persistent_rate: $urandom_range(PER_MILLE),
            blocks: $urandom_range(BLOCKS, 1),
            home_rate: $urandom_range(PER_MILLE),
            fork_rate: $urandom_range(PER_MILLE, 100),
            ring_rate: $urandom_range(PER_MILLE, 100),
            b_rate: $urandom_range(PER_MILLE, 10),
            break_rate: $urandom_range(40),
            off_rate: $urandom_range(20),
            sync_rate: $urandom_range(200),
            reset_rate: $urandom_range(1)
        };
      end
    endcase
    return phase;
  endfunction

  task automatic run_cycles(input int unsigned count);
    repeat (count) drive_cycle();
  endtask

  // every write out of the check and answered
  task automatic drain();
    int unsigned drain_cycles = 0;
    bit          drained = 1'b0;

    knobs = '{
        aw_rate: 0,
        persistent_rate: 0,
        blocks: 1,
        home_rate: 0,
        fork_rate: 700,
        ring_rate: 700,
        b_rate: 500,
        break_rate: 0,
        off_rate: 0,
        sync_rate: 0,
        reset_rate: 0
    };
    while (!drained && (drain_cycles < DRAIN_LIMIT)) begin
      drive_cycle();
      drain_cycles++;
      drained = !bmem_awvalid && (pending.size() == 0);
      for (int unsigned k = 0; k < IDS; k++) drained = drained && (outstanding[k].size() == 0);
    end
    if (!drained) report_error("writes still waiting after the drain");
  endtask

  // The table is filled exactly by writes of IDs 0 and 1 to blocks of their own, which also fills both rings.
  // One more write waits, then the oldest entry must still hold a write of ID 1 to its block once a ring has room.
  task automatic full_table_case();
    int unsigned settle = 0;
    int unsigned waiting = 0;

    drain();
    knobs = '{
        aw_rate: 0,
        persistent_rate: 0,
        blocks: 1,
        home_rate: 0,
        fork_rate: PER_MILLE,
        ring_rate: PER_MILLE,
        b_rate: 0,
        break_rate: 0,
        off_rate: PER_MILLE,
        sync_rate: 0,
        reset_rate: 0
    };
    for (int unsigned i = 0; i < ENTRIES; i++) aw_script.push_back(script_aw(i % 2, own_block(i)));
    aw_script.push_back(script_aw(1, own_block(ENTRIES)));
    while (((aw_script.size() != 0) || bmem_awvalid) && (settle < DRAIN_LIMIT)) begin
      drive_cycle();
      settle++;
    end
    run_cycles(8);
    for (int unsigned k = 0; k < IDS; k++) waiting += outstanding[k].size();
    if ((waiting != ENTRIES) || (pending.size() != 1)) begin
      report_error($sformatf("full table: %0d out of the check, %0d waiting", waiting, pending.size()));
    end

    knobs.off_rate  = 0;
    knobs.sync_rate = PER_MILLE;
    run_cycles(2);
    b_request = 1;
    run_cycles(4);
    b_request = 1;
    aw_script.push_back(script_aw(1, own_block(0)));
    run_cycles(12);
    if (pending.size() != 1) report_error("write over the oldest entry was not held");
    b_request = 0;
    run_cycles(4);
    if (pending.size() != 0) report_error("write over the oldest entry not released by its free");
    drain();
  endtask

  // With one entry left, a write takes it in the cycle that another entry is freed. The next write must get the
  // freed entry. The freed write is not the first of the fill, whose entry number is still in the list slot that
  // the free lands in.
  task automatic last_entry_case();
    int unsigned settle = 0;

    drain();
    knobs = '{
        aw_rate: 0,
        persistent_rate: 0,
        blocks: 1,
        home_rate: 0,
        fork_rate: PER_MILLE,
        ring_rate: PER_MILLE,
        b_rate: 0,
        break_rate: 0,
        off_rate: PER_MILLE,
        sync_rate: 0,
        reset_rate: 0
    };
    for (int unsigned i = 0; i < ENTRIES - 1; i++) aw_script.push_back(script_aw(i % 2, own_block(i)));
    while (((aw_script.size() != 0) || bmem_awvalid || (pending.size() != 0)) && (settle < DRAIN_LIMIT)) begin
      drive_cycle();
      settle++;
    end

    knobs.fork_rate = 0;
    aw_script.push_back(script_aw(1, own_block(ENTRIES)));
    run_cycles(6);
    knobs.fork_rate = PER_MILLE;
    b_request = 1;
    drive_cycle();
    aw_script.push_back(script_aw(1, own_block(ENTRIES + 1)));
    run_cycles(8);
    drain();
  endtask

  initial begin
    int unsigned seed;
    int unsigned taken;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d, %0d IDs, %0d entries", seed, IDS, ENTRIES);

    // blocks that differ in the lowest, the highest and a middle block bit
    block_set[0] = BLOCK_W'({$urandom, $urandom});
    block_set[1] = block_set[0] ^ BLOCK_W'(1);
    block_set[2] = block_set[0] ^ (BLOCK_W'(1) << (BLOCK_W - 1));
    block_set[3] = block_set[0] ^ (BLOCK_W'(1) << (BLOCK_W / 2));
    for (int unsigned b = BLOCKS; b < WIDE_BLOCKS; b++) block_set[b] = block_set[0] ^ BLOCK_W'(b << 2);

    knobs = phase_knobs(0);
    reset_left = 3;
    run_cycles(4);

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      knobs = phase_knobs(phase % PROFILES);
      run_cycles(PHASE_CYCLES);
    end

    full_table_case();
    last_entry_case();

    // one AW a cycle when nothing holds, from an empty table
    drain();
    knobs = '{
        aw_rate: PER_MILLE,
        persistent_rate: 500,
        blocks: BLOCKS,
        home_rate: 0,
        fork_rate: PER_MILLE,
        ring_rate: PER_MILLE,
        b_rate: PER_MILLE,
        break_rate: 0,
        off_rate: PER_MILLE,
        sync_rate: 0,
        reset_rate: 0
    };
    run_cycles(STREAM_WARMUP);
    taken = aw_count;
    run_cycles(STREAM_CYCLES);
    if (aw_count - taken != STREAM_CYCLES) begin
      report_error($sformatf("%0d AWs taken in %0d cycles", aw_count - taken, STREAM_CYCLES));
    end
    drain();
    run_cycles(2);

    $display("%0d issued (%0d mirrored, %0d broken, %0d plain), %0d held cycles, %0d forwarded holds", issues,
             mirrored, broken, plain, held_cycles, forward_holds);
    $display("%0d released by a free, %0d released by the state, %0d frees in the compare cycle, %0d table full",
             free_releases, state_releases, free_in_compare, table_full);
    $display("%0d resets, %0d last entries taken as another was freed", resets, last_entry_swaps);
    if ((errors == 0) && (mirrored != 0) && (broken != 0) && (plain != 0) && (forward_holds != 0)
        && (free_releases != 0) && (state_releases != 0) && (free_in_compare != 0) && (table_full != 0)
        && (last_entry_swaps != 0)
        && (resets >= 2)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
