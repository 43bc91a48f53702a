-- ordering-point pipeline, cycle by cycle

const
  HOSTS: 2;
  BUCKETS: 2;
  SEGMENTS: 4;
  OTHER_SEGMENTS: 1;
  WR_TRACKERS: 3;
  WR_RESERVE: 1;
  WR_CAP: 2;
  RD_TRACKERS: 3;
  RD_RESERVE: 1;
  RD_CAP: 2;
  EPOCHS: 2;
  HELD_DEPTH: 1;
  REG_DEPTH: 3;
  AW_DEPTH: 3;
  AR_DEPTH: 3;
  SEQ_MOD: 8;

type
  host_t: 0..HOSTS-1;
  bucket_t: 0..BUCKETS-1;
  wr_trk_t: 0..WR_TRACKERS-1;
  rd_trk_t: 0..RD_TRACKERS-1;
  epoch_t: 0..EPOCHS-1;
  seq_t: 0..SEQ_MOD-1;
  wr_count_t: 0..WR_CAP;
  rd_count_t: 0..RD_CAP;

  op_t: enum { OP_WRITE, OP_READ, OP_FLUSH, OP_REG };
  resp_t: enum { B_NONE, B_OKAY, B_ERROR };
  rd_state_t: enum { RD_HELD, RD_QUEUED, RD_MEMORY };

  -- set of write trackers, kept only to judge the design
  wr_set_t: array [wr_trk_t] of boolean;

  segment_t: record
    op: op_t;
    bucket: bucket_t;
  end;

  stage_t: record
    valid: boolean;
    host: host_t;
    op: op_t;
    bucket: bucket_t;
    hazard: boolean;
  end;

  wr_tracker_t: record
    used: boolean;
    host: host_t;
    bucket: bucket_t;
    epoch: epoch_t;
    issued: boolean;
    fresh: boolean;
  end;

  rd_tracker_t: record
    used: boolean;
    host: host_t;
    state: rd_state_t;
  end;

  held_t: record
    tracker: rd_trk_t;
    barrier: seq_t;
    reached: boolean;
    bucket: bucket_t;
    older: wr_set_t;
  end;

  reg_op_t: record
    barrier: seq_t;
    reached: boolean;
    older: wr_set_t;
  end;

  flush_t: record
    epoch: epoch_t;
    covered: wr_set_t;
    own: wr_set_t;
    err: boolean;
  end;

var
  -- ordered streams
  budget: array [host_t] of 0..SEGMENTS;
  head_valid: array [host_t] of boolean;
  head: array [host_t] of segment_t;

  -- pipeline
  stage2: stage_t;
  rr_last: host_t;

  -- line table, allocation and retire sequence
  line_count: array [host_t] of array [bucket_t] of wr_count_t;
  alloc_seq: array [host_t] of seq_t;
  retire_seq: array [host_t] of seq_t;

  -- epochs of the single group
  epoch_cur: array [host_t] of epoch_t;
  epoch_pending: array [host_t] of 0..EPOCHS;
  epoch_count: array [host_t] of array [epoch_t] of wr_count_t;
  epoch_err: array [host_t] of array [epoch_t] of boolean;
  open_err: array [host_t] of boolean;

  -- write trackers, per-host list oldest first; the last aw_count are still in the aw queue
  wr_trk: array [wr_trk_t] of wr_tracker_t;
  wr_list: array [host_t] of array [0..WR_CAP-1] of wr_trk_t;
  wr_len: array [host_t] of wr_count_t;
  aw_count: array [host_t] of 0..AW_DEPTH;

  -- read trackers, per-host list in allocation order
  rd_trk: array [rd_trk_t] of rd_tracker_t;
  rd_list: array [host_t] of array [0..RD_CAP-1] of rd_trk_t;
  rd_len: array [host_t] of rd_count_t;
  ar_queue: array [host_t] of array [0..AR_DEPTH-1] of rd_trk_t;
  ar_len: array [host_t] of 0..AR_DEPTH;

  -- held reads, register queue, flush ring
  held: array [host_t] of array [0..HELD_DEPTH-1] of held_t;
  held_len: array [host_t] of 0..HELD_DEPTH;
  reg_queue: array [host_t] of array [0..REG_DEPTH-1] of reg_op_t;
  reg_len: array [host_t] of 0..REG_DEPTH;
  ring: array [host_t] of array [0..EPOCHS-1] of flush_t;
  ring_len: array [host_t] of 0..EPOCHS;

  -- inputs sampled by the next clock
  b_in: array [host_t] of resp_t;
  epoch_free_in: array [host_t] of boolean;
  rd_free_in: array [host_t] of boolean;

-- helpers

function seq_reached(a: seq_t; b: seq_t): boolean;
begin
  return ((a + SEQ_MOD - b) % SEQ_MOD) < SEQ_MOD / 2;
end;

function set_empty(s: wr_set_t): boolean;
begin
  for t: wr_trk_t do
    if s[t] then
      return false;
    endif;
  endfor;
  return true;
end;

function in_flight(h: host_t): wr_set_t;
var
  s: wr_set_t;
begin
  for t: wr_trk_t do
    s[t] := wr_trk[t].used & wr_trk[t].host = h;
  endfor;
  return s;
end;

function stage2_is(h: host_t; op: op_t): boolean;
begin
  return stage2.valid & stage2.host = h & stage2.op = op;
end;

-- reserve and cap, with the stage-2 allocation forwarded
function wr_alloc_ok(h: host_t): boolean;
var
  used: 0..WR_TRACKERS;
  reserved: 0..WR_TRACKERS;
  mine: 0..WR_TRACKERS;
  count: 0..WR_TRACKERS;
begin
  used := 0;
  reserved := 0;
  for k: host_t do
    count := wr_len[k];
    if stage2_is(k, OP_WRITE) then
      count := count + 1;
    endif;
    used := used + count;
    if count < WR_RESERVE then
      reserved := reserved + WR_RESERVE - count;
    endif;
    if k = h then
      mine := count;
    endif;
  endfor;
  return mine < WR_CAP & (mine < WR_RESERVE | WR_TRACKERS - used > reserved);
end;

function rd_alloc_ok(h: host_t): boolean;
var
  used: 0..RD_TRACKERS;
  reserved: 0..RD_TRACKERS;
  mine: 0..RD_TRACKERS;
  count: 0..RD_TRACKERS;
begin
  used := 0;
  reserved := 0;
  for k: host_t do
    count := rd_len[k];
    if stage2_is(k, OP_READ) then
      count := count + 1;
    endif;
    used := used + count;
    if count < RD_RESERVE then
      reserved := reserved + RD_RESERVE - count;
    endif;
    if k = h then
      mine := count;
    endif;
  endfor;
  return mine < RD_CAP & (mine < RD_RESERVE | RD_TRACKERS - used > reserved);
end;

function held_reached(h: host_t; i: 0..HELD_DEPTH-1): boolean;
begin
  return held[h][i].reached | seq_reached(retire_seq[h], held[h][i].barrier);
end;

function reg_reached(h: host_t; i: 0..REG_DEPTH-1): boolean;
begin
  return reg_queue[h][i].reached | seq_reached(retire_seq[h], reg_queue[h][i].barrier);
end;

function release_ready(h: host_t): boolean;
begin
  return held_len[h] > 0 & AR_DEPTH - ar_len[h] >= 2 & held_reached(h, 0);
end;

function any_release_ready(): boolean;
begin
  for h: host_t do
    if release_ready(h) then
      return true;
    endif;
  endfor;
  return false;
end;

-- stage 1 eligibility, on the table values of this cycle
function eligible(h: host_t): boolean;
var
  pending: 0..EPOCHS + 1;
  held_count: 0..HELD_DEPTH + 1;
begin
  if !head_valid[h] then
    return false;
  endif;
  pending := epoch_pending[h];
  if stage2_is(h, OP_FLUSH) then
    pending := pending + 1;
  endif;
  held_count := held_len[h];
  if stage2_is(h, OP_READ) & stage2.hazard then
    held_count := held_count + 1;
  endif;
  switch head[h].op
  case OP_WRITE:
    return wr_alloc_ok(h) & AW_DEPTH - aw_count[h] >= 2 & pending < EPOCHS;
  case OP_READ:
    return rd_alloc_ok(h) & AR_DEPTH - ar_len[h] >= 2 & held_count < HELD_DEPTH
           & !any_release_ready();
  case OP_FLUSH:
    return pending < EPOCHS;
  case OP_REG:
    return REG_DEPTH - reg_len[h] >= 2;
  endswitch;
end;

function hazard(h: host_t): boolean;
begin
  return line_count[h][head[h].bucket] != 0
         | (stage2_is(h, OP_WRITE) & stage2.bucket = head[h].bucket);
end;

procedure ar_push(h: host_t; r: rd_trk_t);
begin
  assert ar_len[h] < AR_DEPTH "ar queue overflow";
  ar_queue[h][ar_len[h]] := r;
  ar_len[h] := ar_len[h] + 1;
  rd_trk[r].state := RD_QUEUED;
end;

procedure forget_tracker(h: host_t; t: wr_trk_t; failed: boolean);
begin
  for i: 0..HELD_DEPTH-1 do
    if i < held_len[h] then
      held[h][i].older[t] := false;
    endif;
  endfor;
  for i: 0..REG_DEPTH-1 do
    if i < reg_len[h] then
      reg_queue[h][i].older[t] := false;
    endif;
  endfor;
  for i: 0..EPOCHS-1 do
    if i < ring_len[h] then
      ring[h][i].covered[t] := false;
      if ring[h][i].own[t] then
        ring[h][i].err := ring[h][i].err | failed;
        ring[h][i].own[t] := false;
      endif;
    endif;
  endfor;
end;

-- stage 2: allocation and table updates of the segment granted last cycle
procedure stage2_update();
var
  h: host_t;
  t: wr_trk_t;
  r: rd_trk_t;
  found: boolean;
begin
  h := stage2.host;
  switch stage2.op
  case OP_WRITE:
    found := false;
    for k: wr_trk_t do
      if !found & !wr_trk[k].used then
        t := k;
        found := true;
      endif;
    endfor;
    assert found "no write tracker at stage 2";
    wr_trk[t].used := true;
    wr_trk[t].host := h;
    wr_trk[t].bucket := stage2.bucket;
    wr_trk[t].epoch := epoch_cur[h];
    wr_trk[t].issued := false;
    wr_trk[t].fresh := true;
    assert wr_len[h] < WR_CAP "write cap exceeded";
    wr_list[h][wr_len[h]] := t;
    wr_len[h] := wr_len[h] + 1;
    assert aw_count[h] < AW_DEPTH "aw queue overflow";
    aw_count[h] := aw_count[h] + 1;
    line_count[h][stage2.bucket] := line_count[h][stage2.bucket] + 1;
    epoch_count[h][epoch_cur[h]] := epoch_count[h][epoch_cur[h]] + 1;
    alloc_seq[h] := (alloc_seq[h] + 1) % SEQ_MOD;

  case OP_READ:
    found := false;
    for k: rd_trk_t do
      if !found & !rd_trk[k].used then
        r := k;
        found := true;
      endif;
    endfor;
    assert found "no read tracker at stage 2";
    rd_trk[r].used := true;
    rd_trk[r].host := h;
    assert rd_len[h] < RD_CAP "read cap exceeded";
    rd_list[h][rd_len[h]] := r;
    rd_len[h] := rd_len[h] + 1;
    if stage2.hazard then
      assert held_len[h] < HELD_DEPTH "held-read queue overflow";
      rd_trk[r].state := RD_HELD;
      held[h][held_len[h]].tracker := r;
      held[h][held_len[h]].barrier := alloc_seq[h];
      held[h][held_len[h]].reached := false;
      held[h][held_len[h]].bucket := stage2.bucket;
      held[h][held_len[h]].older := in_flight(h);
      held_len[h] := held_len[h] + 1;
    else
      for k: wr_trk_t do
        assert !(wr_trk[k].used & wr_trk[k].host = h & wr_trk[k].bucket = stage2.bucket)
          "read passes an earlier overlapping write";
      endfor;
      ar_push(h, r);
    endif;

  case OP_FLUSH:
    assert ring_len[h] < EPOCHS & epoch_pending[h] < EPOCHS "fifth flush accepted";
    ring[h][ring_len[h]].epoch := epoch_cur[h];
    ring[h][ring_len[h]].covered := in_flight(h);
    ring[h][ring_len[h]].err := open_err[h];
    open_err[h] := false;
    for k: wr_trk_t do
      ring[h][ring_len[h]].own[k] := wr_trk[k].used & wr_trk[k].host = h & wr_trk[k].fresh;
      if wr_trk[k].used & wr_trk[k].host = h then
        wr_trk[k].fresh := false;
      endif;
    endfor;
    ring_len[h] := ring_len[h] + 1;
    epoch_cur[h] := (epoch_cur[h] + 1) % EPOCHS;
    epoch_pending[h] := epoch_pending[h] + 1;

  case OP_REG:
    assert reg_len[h] < REG_DEPTH "register queue overflow";
    reg_queue[h][reg_len[h]].barrier := alloc_seq[h];
    reg_queue[h][reg_len[h]].reached := false;
    reg_queue[h][reg_len[h]].older := in_flight(h);
    reg_len[h] := reg_len[h] + 1;
  endswitch;
end;

-- one held read leaves when stage 2 does not use the ar port
procedure release_held(ar_busy: boolean);
var
  done: boolean;
  r: rd_trk_t;
begin
  done := ar_busy;
  for h: host_t do
    if !done & release_ready(h) then
      assert set_empty(held[h][0].older) "held read released before its writes";
      r := held[h][0].tracker;
      for i: 0..HELD_DEPTH-1 do
        if i + 1 < held_len[h] then
          held[h][i] := held[h][i + 1];
        endif;
      endfor;
      held_len[h] := held_len[h] - 1;
      undefine held[h][held_len[h]];
      ar_push(h, r);
      done := true;
    endif;
  endfor;
end;

procedure retire(h: host_t);
var
  t: wr_trk_t;
  failed: boolean;
begin
  t := wr_list[h][0];
  failed := b_in[h] = B_ERROR;
  line_count[h][wr_trk[t].bucket] := line_count[h][wr_trk[t].bucket] - 1;
  epoch_count[h][wr_trk[t].epoch] := epoch_count[h][wr_trk[t].epoch] - 1;
  if failed then
    epoch_err[h][wr_trk[t].epoch] := true;
  endif;
  retire_seq[h] := (retire_seq[h] + 1) % SEQ_MOD;
  if wr_trk[t].fresh & failed then
    open_err[h] := true;
  endif;
  forget_tracker(h, t, failed);
  undefine wr_trk[t];
  wr_trk[t].used := false;
  for i: 0..WR_CAP-1 do
    if i + 1 < wr_len[h] then
      wr_list[h][i] := wr_list[h][i + 1];
    endif;
  endfor;
  wr_len[h] := wr_len[h] - 1;
  undefine wr_list[h][wr_len[h]];
end;

procedure epoch_free(h: host_t);
var
  e: epoch_t;
begin
  e := ring[h][0].epoch;
  epoch_err[h][e] := false;
  epoch_pending[h] := epoch_pending[h] - 1;
  for i: 0..EPOCHS-1 do
    if i + 1 < ring_len[h] then
      ring[h][i] := ring[h][i + 1];
    endif;
  endfor;
  ring_len[h] := ring_len[h] - 1;
  undefine ring[h][ring_len[h]];
end;

procedure read_free(h: host_t);
var
  r: rd_trk_t;
begin
  r := rd_list[h][0];
  undefine rd_trk[r];
  rd_trk[r].used := false;
  for i: 0..RD_CAP-1 do
    if i + 1 < rd_len[h] then
      rd_list[h][i] := rd_list[h][i + 1];
    endif;
  endfor;
  rd_len[h] := rd_len[h] - 1;
  undefine rd_list[h][rd_len[h]];
end;

procedure reset_state();
begin
  for h: host_t do
    budget[h] := (h = 0) ? SEGMENTS : OTHER_SEGMENTS;
    head_valid[h] := false;
    undefine head[h];
    for b: bucket_t do
      line_count[h][b] := 0;
    endfor;
    alloc_seq[h] := 0;
    retire_seq[h] := 0;
    epoch_cur[h] := 0;
    epoch_pending[h] := 0;
    open_err[h] := false;
    for e: epoch_t do
      epoch_count[h][e] := 0;
      epoch_err[h][e] := false;
    endfor;
    undefine wr_list[h];
    wr_len[h] := 0;
    aw_count[h] := 0;
    undefine rd_list[h];
    rd_len[h] := 0;
    undefine ar_queue[h];
    ar_len[h] := 0;
    undefine held[h];
    held_len[h] := 0;
    undefine reg_queue[h];
    reg_len[h] := 0;
    undefine ring[h];
    ring_len[h] := 0;
    b_in[h] := B_NONE;
    epoch_free_in[h] := false;
    rd_free_in[h] := false;
  endfor;
  undefine stage2;
  stage2.valid := false;
  rr_last := HOSTS - 1;
  for t: wr_trk_t do
    undefine wr_trk[t];
    wr_trk[t].used := false;
  endfor;
  for r: rd_trk_t do
    undefine rd_trk[r];
    rd_trk[r].used := false;
  endfor;
end;

-- clock

rule "clock"
  true
==>
var
  grant_valid: boolean;
  grant: host_t;
  candidate: host_t;
  grant_hazard: boolean;
  ar_busy: boolean;
begin
  -- stage 1 on this cycle's values
  grant_valid := false;
  for i: 1..HOSTS do
    candidate := (rr_last + i) % HOSTS;
    if !grant_valid & eligible(candidate) then
      grant := candidate;
      grant_valid := true;
    endif;
  endfor;
  if grant_valid & head[grant].op = OP_READ then
    grant_hazard := hazard(grant);
  endif;

  -- stage 2 and the ar port
  ar_busy := false;
  if stage2.valid then
    ar_busy := stage2.op = OP_READ & !stage2.hazard;
    stage2_update();
  endif;
  release_held(ar_busy);

  -- barriers are sticky once reached, so a long wait cannot wrap the compare
  for h: host_t do
    for i: 0..HELD_DEPTH-1 do
      if i < held_len[h] then
        held[h][i].reached := held_reached(h, i);
      endif;
    endfor;
    for i: 0..REG_DEPTH-1 do
      if i < reg_len[h] then
        reg_queue[h][i].reached := reg_reached(h, i);
      endif;
    endfor;
  endfor;

  -- retire, epoch free and read free merge with stage 2
  for h: host_t do
    if b_in[h] != B_NONE then
      retire(h);
    endif;
    b_in[h] := B_NONE;
    if epoch_free_in[h] then
      epoch_free(h);
    endif;
    epoch_free_in[h] := false;
    if rd_free_in[h] then
      read_free(h);
    endif;
    rd_free_in[h] := false;
  endfor;

  -- advance
  undefine stage2;
  stage2.valid := false;
  if grant_valid then
    stage2.valid := true;
    stage2.host := grant;
    stage2.op := head[grant].op;
    if head[grant].op = OP_WRITE | head[grant].op = OP_READ then
      stage2.bucket := head[grant].bucket;
    endif;
    if head[grant].op = OP_READ then
      stage2.hazard := grant_hazard;
    endif;
    head_valid[grant] := false;
    undefine head[grant];
    rr_last := grant;
  endif;
end;

-- hosts

ruleset h: host_t; op: op_t; b: bucket_t do
  rule "host offers segment"
    !head_valid[h] & budget[h] > 0 & (op = OP_WRITE | op = OP_READ | b = 0)
  ==>
  begin
    head_valid[h] := true;
    head[h].op := op;
    if op = OP_WRITE | op = OP_READ then
      head[h].bucket := b;
    endif;
    budget[h] := budget[h] - 1;
  end;
endruleset;

-- scheduler, memory and the other units

ruleset h: host_t do
  rule "scheduler issues aw"
    aw_count[h] > 0
  ==>
  begin
    wr_trk[wr_list[h][wr_len[h] - aw_count[h]]].issued := true;
    aw_count[h] := aw_count[h] - 1;
  end;

  rule "scheduler issues ar"
    ar_len[h] > 0
  ==>
  begin
    rd_trk[ar_queue[h][0]].state := RD_MEMORY;
    for i: 0..AR_DEPTH-1 do
      if i + 1 < ar_len[h] then
        ar_queue[h][i] := ar_queue[h][i + 1];
      endif;
    endfor;
    ar_len[h] := ar_len[h] - 1;
    undefine ar_queue[h][ar_len[h]];
  end;

  rule "route frees oldest read"
    !rd_free_in[h] & rd_len[h] > 0 & rd_trk[rd_list[h][0]].state = RD_MEMORY
  ==>
  begin
    rd_free_in[h] := true;
  end;

  rule "regs releases register op"
    reg_len[h] > 0 & reg_reached(h, 0)
  ==>
  begin
    assert set_empty(reg_queue[h][0].older) "register op released before its writes";
    for i: 0..REG_DEPTH-1 do
      if i + 1 < reg_len[h] then
        reg_queue[h][i] := reg_queue[h][i + 1];
      endif;
    endfor;
    reg_len[h] := reg_len[h] - 1;
    undefine reg_queue[h][reg_len[h]];
  end;

  rule "flush completes ring head"
    !epoch_free_in[h] & ring_len[h] > 0 & epoch_count[h][ring[h][0].epoch] = 0
  ==>
  begin
    assert set_empty(ring[h][0].covered) "flush completes with an earlier write in flight";
    assert epoch_err[h][ring[h][0].epoch] = ring[h][0].err "epoch error bit wrong";
    epoch_free_in[h] := true;
  end;
endruleset;

ruleset h: host_t; failed: boolean do
  rule "memory b"
    b_in[h] = B_NONE & wr_len[h] > 0 & wr_len[h] > aw_count[h]
  ==>
  begin
    b_in[h] := failed ? B_ERROR : B_OKAY;
  end;
endruleset;

rule "all segments done"
  forall h: host_t do
    budget[h] = 0 & !head_valid[h] & wr_len[h] = 0 & rd_len[h] = 0 & held_len[h] = 0
    & reg_len[h] = 0 & ring_len[h] = 0 & b_in[h] = B_NONE & !epoch_free_in[h] & !rd_free_in[h]
  endforall & !stage2.valid
==>
begin
  for h: host_t do
    for b: bucket_t do
      assert line_count[h][b] = 0 "line counter left nonzero";
    endfor;
    for e: epoch_t do
      assert epoch_count[h][e] = 0 "epoch left busy";
      assert e = epoch_cur[h] | !epoch_err[h][e] "closed epoch left with its error bit";
    endfor;
    assert epoch_pending[h] = 0 "flush left pending";
    assert epoch_err[h][epoch_cur[h]] = open_err[h] "open epoch error bit wrong";
    assert alloc_seq[h] = retire_seq[h] "sequences differ at rest";
  endfor;
  reset_state();
end;

startstate
begin
  reset_state();
end;

-- invariants

function line_exact(h: host_t; b: bucket_t): boolean;
var
  count: 0..WR_TRACKERS;
begin
  count := 0;
  for t: wr_trk_t do
    if wr_trk[t].used then
      if wr_trk[t].host = h & wr_trk[t].bucket = b then
        count := count + 1;
      endif;
    endif;
  endfor;
  return line_count[h][b] = count;
end;

function epoch_exact(h: host_t; e: epoch_t): boolean;
var
  count: 0..WR_TRACKERS;
begin
  count := 0;
  for t: wr_trk_t do
    if wr_trk[t].used then
      if wr_trk[t].host = h & wr_trk[t].epoch = e then
        count := count + 1;
      endif;
    endif;
  endfor;
  return epoch_count[h][e] = count;
end;

invariant "line counters exact"
  forall h: host_t do
    forall b: bucket_t do
      line_exact(h, b)
    endforall
  endforall;

invariant "epoch counters exact"
  forall h: host_t do
    forall e: epoch_t do
      epoch_exact(h, e)
    endforall
  endforall;

invariant "held-read barriers exact"
  forall h: host_t do
    forall i: 0..HELD_DEPTH-1 do
      i >= held_len[h] | held_reached(h, i) = set_empty(held[h][i].older)
    endforall
  endforall;

invariant "register barriers exact"
  forall h: host_t do
    forall i: 0..REG_DEPTH-1 do
      i >= reg_len[h] | reg_reached(h, i) = set_empty(reg_queue[h][i].older)
    endforall
  endforall;
