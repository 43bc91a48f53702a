const
  WRITES: 2;
  READS: 2;
  WRITE_TRACKERS: 2;
  READ_TRACKERS: 1;
  STREAM_DEPTH: 3;
  LINK_DOWNS: 1;
  LOG_IDS: 1;
  LOG_WRITES: 1;

type
  write_id_t: 1..WRITES;
  read_id_t: 1..READS;

  -- reads share the id range in the stream, so READS must not exceed WRITES
  op_id_t: 1..WRITES;
  epoch_t: 0..1;
  stream_count_t: 0..STREAM_DEPTH;
  log_id_t: 0..LOG_IDS-1;
  log_index_t: 0..LOG_WRITES-1;
  log_count_t: 0..LOG_WRITES;
  tracker_count_t: 0..WRITE_TRACKERS;

  op_kind_t: enum { OP_WRITE, OP_READ, OP_FLUSH };
  write_stage_t: enum { WR_UNSENT, WR_STREAM, WR_TRACKER, WR_ISSUED, WR_RETIRED };
  read_stage_t: enum { RD_UNSENT, RD_STREAM, RD_TRACKER, RD_DONE };
  flush_stage_t: enum { FL_UNSENT, FL_STREAM, FL_PENDING, FL_DONE };
  fate_t: enum { IN_FLIGHT, DURABLE, LOST };
  drain_state_t: enum { IDLE, QUIESCE, GATHER, LOG, DONE, RELEASE };
  log_result_t: enum { LOG_WAIT, LOG_OKAY, LOG_ERROR, LOG_TIMEOUT };
  log_stage_t: enum { LW_PRESENTED, LW_ACCEPTED };

  stream_op_t: record
    kind: op_kind_t;
    id: op_id_t;
  end;

  -- fate and before_drain are kept only to judge the design
  write_t: record
    stage: write_stage_t;
    w_done: boolean;
    drop: boolean;
    epoch: epoch_t;
    before_drain: boolean;
    fate: fate_t;
  end;

  flush_t: record
    stage: flush_stage_t;
    err: boolean;
    before_drain: boolean;
  end;

  status_t: record
    seq_assigned: boolean;
    seq_completed: boolean;
    last_error: boolean;
    error_pending: boolean;
    trackers: tracker_count_t;
    busy: boolean;
  end;

  -- current only judges which drain a b belongs to
  log_write_t: record
    id: log_id_t;
    stage: log_stage_t;
    current: boolean;
  end;

var
  -- host and link
  writes_issued: 0..WRITES;
  reads_issued: 0..READS;
  link_up: boolean;
  link_downs: 0..LINK_DOWNS;
  writes: array [write_id_t] of write_t;
  reads: array [read_id_t] of read_stage_t;
  flush: flush_t;

  -- ordered stream
  stream: array [0..STREAM_DEPTH-1] of stream_op_t;
  stream_count: stream_count_t;

  -- epochs of the group
  current_epoch: epoch_t;
  epoch_count: array [epoch_t] of 0..WRITES;
  epoch_err: array [epoch_t] of boolean;
  grp_err: boolean;

  -- quiesce in the bridge
  registered: boolean;
  ack: boolean;

  -- sequencer
  state: drain_state_t;
  req: boolean;
  pf_en: boolean;
  warning: boolean;
  log_en: boolean;
  clean: boolean;
  timed_out: boolean;
  log_result: log_result_t;
  log_offered: boolean;
  drain_id: log_id_t;
  entry: status_t;
  ok: boolean;

  -- log writes on the fabric, oldest first
  log_writes: array [0..LOG_WRITES-1] of log_write_t;
  log_count: log_count_t;

  -- checker state
  drain_window: boolean;

-- helpers

procedure stream_push(kind: op_kind_t; id: op_id_t);
begin
  stream[stream_count].kind := kind;
  stream[stream_count].id := id;
  stream_count := stream_count + 1;
end;

procedure stream_pop();
begin
  for i: 0..STREAM_DEPTH-2 do
    stream[i] := stream[i+1];
  endfor;
  undefine stream[STREAM_DEPTH-1];
  stream_count := stream_count - 1;
end;

procedure log_remove(i: log_index_t);
begin
  for j: log_index_t do
    if j >= i & j < LOG_WRITES-1 then
      log_writes[j] := log_writes[j+1];
    endif;
  endfor;
  undefine log_writes[LOG_WRITES-1];
  log_count := log_count - 1;
end;

function log_presented(): boolean;
begin
  return exists i: log_index_t do
    i < log_count & log_writes[i].stage = LW_PRESENTED
  endexists;
end;

function log_id_busy(id: log_id_t): boolean;
begin
  return exists i: log_index_t do
    i < log_count & log_writes[i].id = id
  endexists;
end;

function trackers_in_use(): tracker_count_t;
var
  n: tracker_count_t;
begin
  n := 0;
  for w: write_id_t do
    if writes[w].stage = WR_TRACKER | writes[w].stage = WR_ISSUED then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function read_tracker_free(): boolean;
var
  n: 0..READS;
begin
  n := 0;
  for r: read_id_t do
    if reads[r] = RD_TRACKER then
      n := n + 1;
    endif;
  endfor;
  return n < READ_TRACKERS;
end;

function earlier_retired(w: write_id_t): boolean;
begin
  return forall v: write_id_t do v < w -> writes[v].stage = WR_RETIRED endforall;
end;

function accepted(w: write_id_t): boolean;
begin
  return writes[w].stage != WR_UNSENT;
end;

-- the bridge's own view, as the status port and the acknowledge see it
function quiescent(): boolean;
begin
  return stream_count = 0
    & trackers_in_use() = 0
    & (forall w: write_id_t do accepted(w) -> writes[w].w_done endforall)
    & flush.stage != FL_PENDING;
end;

function error_pending(): boolean;
begin
  return grp_err | epoch_err[1] | (epoch_err[0] & flush.stage != FL_DONE);
end;

procedure read_status(var s: status_t);
begin
  s.seq_assigned := flush.stage = FL_PENDING | flush.stage = FL_DONE;
  s.seq_completed := flush.stage = FL_DONE;
  if flush.stage = FL_DONE then
    s.last_error := flush.err;
  else
    s.last_error := false;
  endif;
  s.error_pending := error_pending();
  s.trackers := trackers_in_use();
  s.busy := stream_count > 0;
end;

procedure retire(w: write_id_t; okay: boolean);
begin
  epoch_count[writes[w].epoch] := epoch_count[writes[w].epoch] - 1;
  if okay then
    writes[w].fate := DURABLE;
  else
    writes[w].fate := LOST;
    epoch_err[writes[w].epoch] := true;
    grp_err := true;
  endif;
  writes[w].stage := WR_RETIRED;
  undefine writes[w].drop;
end;

procedure host_handshake();
begin
  assert !drain_window "host handshake between the drain point and the release";
end;

-- the warning is read only in idle, done and release, so it enters done low and may rise at once
procedure enter_done();
begin
  assert clean | timed_out "done without acknowledge or timeout";
  assert !log_en | log_result != LOG_WAIT "done while the log waits for its b";
  state := DONE;
  warning := false;
  ok := clean & !entry.error_pending & (!log_en | log_result = LOG_OKAY);
end;

procedure clear_drain();
begin
  undefine log_en;
  undefine clean;
  undefine timed_out;
  undefine log_result;
  undefine log_offered;
  undefine entry;
  undefine ok;
end;

procedure initialize();
begin
  writes_issued := 0;
  reads_issued := 0;
  link_up := true;
  link_downs := 0;
  for w: write_id_t do
    undefine writes[w];
    writes[w].stage := WR_UNSENT;
  endfor;
  for r: read_id_t do
    reads[r] := RD_UNSENT;
  endfor;
  undefine flush;
  flush.stage := FL_UNSENT;
  undefine stream;
  stream_count := 0;
  current_epoch := 0;
  for e: epoch_t do
    epoch_count[e] := 0;
    epoch_err[e] := false;
  endfor;
  grp_err := false;
  registered := false;
  ack := false;
  state := IDLE;
  req := false;
  pf_en := false;
  warning := false;
  clear_drain();
  drain_id := 0;
  undefine log_writes;
  log_count := 0;
  drain_window := false;
end;

-- host

-- every write is persistent, since one without the attribute holds its tracker the same way
rule "host write address"
  !registered & writes_issued < WRITES & stream_count < STREAM_DEPTH
==>
var
  w: write_id_t;
begin
  host_handshake();
  if link_up then
    writes_issued := writes_issued + 1;
    w := writes_issued;
    writes[w].stage := WR_STREAM;
    writes[w].w_done := false;
    writes[w].drop := false;
    writes[w].before_drain := false;
    writes[w].fate := IN_FLIGHT;
    stream_push(OP_WRITE, w);
  endif;
end;

-- beats after a link-down are taken with SLVERR, and the write stays dropped
ruleset w: write_id_t do
  rule "host last w beat"
    accepted(w) & !writes[w].w_done
  ==>
  begin
    writes[w].w_done := true;
  end;
endruleset;

rule "host read address"
  !registered & reads_issued < READS & stream_count < STREAM_DEPTH
==>
begin
  host_handshake();
  if link_up then
    reads_issued := reads_issued + 1;
    reads[reads_issued] := RD_STREAM;
    stream_push(OP_READ, reads_issued);
  endif;
end;

-- a host that holds rready low never takes this step
ruleset r: read_id_t do
  rule "host takes read data"
    reads[r] = RD_TRACKER
  ==>
  begin
    reads[r] := RD_DONE;
  end;
endruleset;

-- the w beat of the register write goes with its address
rule "host flush_req"
  !registered & flush.stage = FL_UNSENT & stream_count < STREAM_DEPTH
==>
begin
  host_handshake();
  if link_up then
    flush.stage := FL_STREAM;
    flush.before_drain := false;
    stream_push(OP_FLUSH, 1);
  endif;
end;

rule "link down"
  link_up & link_downs < LINK_DOWNS
==>
begin
  link_up := false;
  link_downs := link_downs + 1;
  for w: write_id_t do
    if (writes[w].stage = WR_STREAM | writes[w].stage = WR_TRACKER) & !writes[w].w_done then
      writes[w].drop := true;
    endif;
  endfor;
end;

rule "link up"
  !link_up
==>
begin
  link_up := true;
end;

-- ordering point

rule "ordering point takes head"
  stream_count > 0
  & (stream[0].kind = OP_WRITE -> trackers_in_use() < WRITE_TRACKERS)
  & (stream[0].kind = OP_READ -> read_tracker_free())
==>
var
  id: op_id_t;
begin
  id := stream[0].id;
  switch stream[0].kind
  case OP_WRITE:
    writes[id].stage := WR_TRACKER;
    writes[id].epoch := current_epoch;
    epoch_count[current_epoch] := epoch_count[current_epoch] + 1;
  case OP_READ:
    reads[id] := RD_TRACKER;
  case OP_FLUSH:
    flush.stage := FL_PENDING;
    current_epoch := 1;
  endswitch;
  stream_pop();
end;

-- memory, in issue order on one id

ruleset w: write_id_t do
  rule "scheduler issues write"
    writes[w].stage = WR_TRACKER & writes[w].w_done & !writes[w].drop
    & (forall v: write_id_t do
         v < w -> writes[v].stage = WR_ISSUED | writes[v].stage = WR_RETIRED
       endforall)
  ==>
  begin
    writes[w].stage := WR_ISSUED;
  end;

  rule "scheduler retires dropped write"
    writes[w].stage = WR_TRACKER & writes[w].drop & earlier_retired(w)
  ==>
  begin
    retire(w, false);
  end;
endruleset;

-- a b held by the fabric is a b that never comes
ruleset w: write_id_t; okay: boolean do
  rule "memory b"
    writes[w].stage = WR_ISSUED & earlier_retired(w)
  ==>
  begin
    retire(w, okay);
  end;
endruleset;

rule "flush completes"
  flush.stage = FL_PENDING & epoch_count[0] = 0
==>
begin
  flush.stage := FL_DONE;
  flush.err := epoch_err[0] | grp_err;
  if !flush.err then
    for w: write_id_t do
      if accepted(w) & writes[w].stage != WR_STREAM then
        if writes[w].epoch = 0 then
          assert writes[w].fate = DURABLE "flush success with an earlier write not durable";
        endif;
      endif;
    endfor;
  endif;
  epoch_err[0] := false;
end;

-- quiesce in the bridge

rule "bridge registers request"
  req & !registered
==>
begin
  registered := true;
  drain_window := true;
  for w: write_id_t do
    if accepted(w) then
      writes[w].before_drain := true;
    endif;
  endfor;
  if flush.stage != FL_UNSENT then
    flush.before_drain := true;
  endif;
end;

rule "bridge acknowledges"
  req & registered & !ack & quiescent()
==>
begin
  ack := true;
end;

rule "bridge sees request fall"
  !req & registered
==>
begin
  registered := false;
  ack := false;
end;

-- sequencer

procedure trigger(log_enable: boolean);
begin
  state := QUIESCE;
  req := true;
  undefine warning;
  log_en := log_enable;
  clean := false;
  timed_out := false;
  log_result := LOG_WAIT;

  -- the absolute id matters only against a log write still outstanding
  if log_count = 0 then
    drain_id := 0;
  else
    drain_id := (drain_id + 1) % LOG_IDS;
  endif;

  -- a fall the bridge has not yet seen leaves the earlier drain point in force
  drain_window := registered;
  for i: 0..LOG_WRITES-1 do
    if i < log_count then
      log_writes[i].current := false;
    endif;
  endfor;
end;

-- the trigger is the level, so a warning that rose outside idle is still seen
function warning_cause(): boolean;
begin
  return warning & pf_en;
end;

ruleset log_enable: boolean do
  rule "firmware start"
    state = IDLE
  ==>
  begin
    trigger(log_enable);
  end;

  rule "warning starts drain"
    state = IDLE & warning_cause()
  ==>
  begin
    trigger(log_enable);
  end;
endruleset;

rule "sequencer sees acknowledge"
  state = QUIESCE & ack
==>
begin
  clean := true;
  state := GATHER;
end;

-- gather reads no earlier than the cycle after the request rises, the drain point
rule "drain limit expires"
  state = QUIESCE & registered
==>
begin
  timed_out := true;
  state := GATHER;
end;

rule "sequencer gathers status"
  state = GATHER
==>
begin
  read_status(entry);
  if clean then
    assert !entry.busy & entry.trackers = 0 & entry.seq_completed = entry.seq_assigned
      "status after the acknowledge shows work left";
  endif;
  if entry.error_pending then
    assert exists w: write_id_t do
        accepted(w) & writes[w].fate = LOST
      endexists "error pending with no write lost";
  endif;

  if log_en then
    log_offered := false;
    state := LOG;
  else
    enter_done();
  endif;
end;

-- the burst waits for the earlier one's aw and w, and for the b of an earlier burst with its id
rule "sequencer offers log"
  state = LOG & !log_offered & !log_presented() & !log_id_busy(drain_id)
==>
begin
  assert log_count < LOG_WRITES "log writes outstanding beyond the model";
  log_writes[log_count].id := drain_id;
  log_writes[log_count].stage := LW_PRESENTED;
  log_writes[log_count].current := true;
  log_count := log_count + 1;
  log_offered := true;
end;

rule "log limit expires"
  state = LOG
==>
begin
  log_result := LOG_TIMEOUT;
  enter_done();
end;

rule "firmware release"
  state = DONE & !(warning & pf_en)
==>
begin
  req := false;
  drain_window := false;
  state := RELEASE;
  clear_drain();
end;

rule "sequencer returns to idle"
  state = RELEASE & !ack
==>
begin
  state := IDLE;
end;

-- firmware and supply

rule "firmware sets pf_en"
  state = IDLE & !pf_en
==>
begin
  pf_en := true;
end;

-- idle samples the level in the cycle it rises, before any later change
rule "firmware clears pf_en"
  state = IDLE & pf_en & !warning
==>
begin
  pf_en := false;
end;

function warning_read(): boolean;
begin
  return state = IDLE | state = DONE | state = RELEASE;
end;

rule "warning rises"
  warning_read() & !warning
==>
begin
  warning := true;
end;

rule "warning falls"
  warning_read() & warning & !(state = IDLE & pf_en)
==>
begin
  warning := false;
end;

-- log writes on the fabric

ruleset i: log_index_t do
  rule "fabric takes log write"
    i < log_count & log_writes[i].stage = LW_PRESENTED
  ==>
  begin
    log_writes[i].stage := LW_ACCEPTED;
  end;
endruleset;

-- b in order within one id, and a b that no waiting log matches is dropped
ruleset i: log_index_t; okay: boolean do
  rule "log b"
    i < log_count & log_writes[i].stage = LW_ACCEPTED
    & (forall j: log_index_t do j < i -> log_writes[j].id != log_writes[i].id endforall)
  ==>
  begin
    if state = LOG & log_offered & log_writes[i].id = drain_id then
      assert log_writes[i].current "b of an earlier drain's log taken for this one";
      if okay then
        log_result := LOG_OKAY;
      else
        log_result := LOG_ERROR;
      endif;
      enter_done();
    endif;
    log_remove(i);
  end;
endruleset;

-- the power controller removes power once done is high, and the next boot starts from reset
rule "power removed"
  state = DONE
==>
begin
  for w: write_id_t do
    if accepted(w) then
      if writes[w].before_drain then
        if clean then
          assert writes[w].fate != IN_FLIGHT "clean drain with a write in flight";
        endif;
        if ok then
          assert writes[w].fate = DURABLE "ok with a write not durable";
        endif;
        if writes[w].fate != DURABLE then
          assert entry.error_pending | entry.busy | entry.trackers > 0
            "log hides a lost write";
        endif;
      endif;
    endif;
  endfor;
  initialize();
end;

-- invariants

invariant "ok only with a clean drain, no error pending and the log written"
  state = DONE & ok -> clean & !entry.error_pending & (!log_en | log_result = LOG_OKAY);

invariant "request held from trigger to release"
  (state = QUIESCE | state = GATHER | state = LOG | state = DONE) = req;

invariant "acknowledge only while quiescent"
  ack -> registered & quiescent();

invariant "acknowledge covers every write and flush before the drain point"
  ack -> (forall w: write_id_t do
            accepted(w) -> (writes[w].before_drain & writes[w].stage = WR_RETIRED)
          endforall)
         & (flush.stage != FL_UNSENT -> flush.before_drain & flush.stage = FL_DONE);

invariant "acknowledge unexpected in idle"
  state = IDLE -> !ack;

invariant "warning with pf_en in idle starts a drain"
  state = IDLE & warning & pf_en -> warning_cause();

invariant "one log write offered at a time"
  forall i: log_index_t do
    forall j: log_index_t do
      i < j & j < log_count -> log_writes[i].stage = LW_ACCEPTED
    endforall
  endforall;

invariant "error pending whenever a write was lost"
  (exists w: write_id_t do
     accepted(w) & writes[w].fate = LOST
   endexists) -> error_pending();

startstate
begin
  initialize();
end;
